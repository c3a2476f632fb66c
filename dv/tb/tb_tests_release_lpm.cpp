#include <algorithm>
#include <cstdlib>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "../alpm/alpm_alloc.h"
#include "tb_common.h"
#include "tb_maint_model.h"
#include "tb_tests.h"

namespace tb {
namespace {

constexpr int kL3Split = 3072;

std::string route_text(const kc::Route& r) {
  if (r.ipv6) return format("vrf 0x%03x %016llx/%d", r.vrf, (unsigned long long)r.address, r.length);
  return format("vrf 0x%03x %u.%u.%u.%u/%d", r.vrf, unsigned(r.address >> 24) & 255, unsigned(r.address >> 16) & 255,
                unsigned(r.address >> 8) & 255, unsigned(r.address) & 255, r.length);
}

// routes of each family in L3 (every length but 0) at the committed epoch
std::pair<size_t, size_t> bucket_routes(const Env& env) {
  size_t v4 = 0, v6 = 0;
  for (const auto& r : env.model.audit_routes())
    if (r.length > 0) ++(r.ipv6 ? v6 : v4);
  return {v4, v6};
}

// SET_SPLIT may refuse only when the rows left to a family cannot take its buckets. A live bucket holds at least one
// route, so the routes of a family bound its buckets, and a split that leaves at least that many buckets to each
// family must be carried out.
bool split_fits(size_t v4_routes, size_t v6_routes, int row) {
  return v4_routes <= 2 * static_cast<size_t>(row) && v6_routes <= static_cast<size_t>(kc::kL3Rows - row);
}

// the split moves back and forth while lookups of both families in many vrfs run at line rate
void lpm_set_split_churn(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  RouteGen gen;
  gen.vrfs.clear();
  for (int v = 0; v < 96; ++v) gen.vrfs.push_back(static_cast<uint16_t>(0x100 + 37 * v));
  gen.ipv6_share = 0.45;
  gen.nest_share = 0.35;
  gen.default_share = 0.03;
  t->vrfs = gen.vrfs;
  t->random_share = 0.05;

  std::vector<kc::Route> present;
  auto add = [&](int n) {
    for (int i = 0; i < n; ++i) {
      kc::Route r = gen.make(env.rng, present);
      auto same = std::find_if(present.begin(), present.end(), [&](const kc::Route& o) { return same_route(o, r); });
      if (same == present.end())
        present.push_back(r);
      else
        *same = r;
      t->routes.push_back(r);
      lpm_insert(env, r);
      throttle(env, 16);
    }
  };
  auto drop = [&](int n) {
    for (int i = 0; i < n && !present.empty(); ++i) {
      const size_t k = env.rng.range(0, present.size() - 1);
      lpm_delete(env, present[k]);
      present.erase(present.begin() + k);
      throttle(env, 16);
    }
  };
  add(600);
  env.wait_commands();
  if (t->routes.size() > 2000) t->routes.erase(t->routes.begin(), t->routes.end() - 2000);

  const int rows[] = {1024, 5200, 2048, 4608, 1536, 3584, 5600, 1280, 4096, 2560};
  int moved = 0;
  for (int row : rows) {
    const auto [v4, v6] = bucket_routes(env);
    const uint16_t before = env.model.epoch();
    auto split = env.send(kc::cmd_set_split(row, env.next_cookie()));
    add(30);
    drop(15);
    env.wait_commands();
    env.run(300);
    const uint8_t code = env.receipt_of(split).got.code;
    std::printf("lpm_set_split_churn: SET_SPLIT %d with %zu IPv4 and %zu IPv6 routes answered %u, epoch %u to %u\n", row,
                v4, v6, code, before, env.receipt_of(split).got.epoch);
    expect(code == rc::kOk || code == rc::kTableFull, format("SET_SPLIT %d answered code %u", row, code));
    expect(code == rc::kOk || !split_fits(v4, v6, row),
           format("SET_SPLIT %d answered TABLE_FULL with %zu IPv4 routes for %d buckets and %zu IPv6 routes for %d "
                  "buckets",
                  row, v4, 2 * row, v6, kc::kL3Rows - row));
    moved += code == rc::kOk;
    env.expect_reg(KC_REG_LPM_SPLIT, static_cast<uint32_t>(env.model.split()), 0x1fff);
  }
  const auto& u = env.model.unpredicted();
  expect(u.lpm_table_full == 0 && u.txn_too_large == 0,
         format("route refusals in a small table: TABLE_FULL %llu, TXN_TOO_LARGE %llu",
                (unsigned long long)u.lpm_table_full, (unsigned long long)u.txn_too_large));
  expect(moved == static_cast<int>(sizeof(rows) / sizeof(rows[0])), format("only %d of the splits moved", moved));
  expect(counts.lpm_hit > 20000 && counts.lpm_default > 100,
         format("too few lookups hit: %llu hits, %llu defaults", (unsigned long long)counts.lpm_hit,
                (unsigned long long)counts.lpm_default));
  finish(env);
}

// the allocation policy run beside the block, which gives the number of pivots the L2 table holds
class AlpmShadow {
 public:
  AlpmShadow()
      : v4_(kc_alpm::kV4KeyBits, 2 * kL3Split, policy()), v6_(kc_alpm::kV6KeyBits, kc::kL3Rows - kL3Split, policy()) {}

  static kc_alpm::Policy policy() {
    kc_alpm::Policy p;
    p.name = "merge";
    p.bucketMerge = true;
    p.entryMerge = true;
    p.entryMergeLimit = 48;
    p.reserve = 8;
    return p;
  }

  static kc_alpm::Prefix prefix(const kc::Route& r) {
    return kc_alpm::truncate(kc_alpm::Prefix{r.vrf, 0, r.ipv6 ? r.address : r.address << 32},
                             kc_alpm::kVrfBits + r.length);
  }

  void insert(const kc::Route& r) {
    if (r.length == 0) return;
    const kc_alpm::Status status = family(r.ipv6).insert(prefix(r));
    expect(status == kc_alpm::Status::ok,
           format("the allocation policy refused %s: %s", route_text(r).c_str(), kc_alpm::statusName(status)));
    family(r.ipv6).commit();
    live(r.ipv6).push_back(prefix(r));
  }

  void remove(const kc::Route& r) {
    if (r.length == 0) return;
    expect(family(r.ipv6).remove(prefix(r)), "the allocation policy could not delete " + route_text(r));
    family(r.ipv6).commit();
    auto& l = live(r.ipv6);
    l.erase(std::find(l.begin(), l.end(), prefix(r)));
  }

  int pivots() const { return v4_.stats().pivots + v6_.stats().pivots; }
  int pivots(bool ipv6) const { return (ipv6 ? v6_ : v4_).stats().pivots; }
  int entry_splits() const { return int(v4_.stats().entrySplits + v6_.stats().entrySplits); }
  long bucket_splits() const { return v4_.stats().bucketSplits + v6_.stats().bucketSplits; }
  long bucket_merges() const { return v4_.stats().bucketMerges + v6_.stats().bucketMerges; }

  void check() const {
    const std::string v4 = v4_.check(live4_), v6 = v6_.check(live6_);
    expect(v4.empty() && v6.empty(), "the allocation policy breaks its own invariants: " + v4 + " " + v6);
  }

 private:
  kc_alpm::Alpm& family(bool ipv6) { return ipv6 ? v6_ : v4_; }
  std::vector<kc_alpm::Prefix>& live(bool ipv6) { return ipv6 ? live6_ : live4_; }

  kc_alpm::Alpm v4_, v6_;
  std::vector<kc_alpm::Prefix> live4_, live6_;
};

// route commands in flight, applied to the shadow in receipt order once answered OK
class Ledger {
 public:
  Ledger(Env& env, AlpmShadow& shadow) : env_(env), shadow_(shadow) {}

  CommandPtr insert(const kc::Route& r) {
    auto c = lpm_insert(env_, r);
    pending_.push_back({c, r, true});
    return c;
  }
  CommandPtr remove(const kc::Route& r) {
    auto c = lpm_delete(env_, r);
    pending_.push_back({c, r, false});
    return c;
  }

  void settle() {
    env_.wait_commands(2000000);
    for (const auto& p : pending_) {
      const uint8_t code = env_.receipt_of(p.command).got.code;
      expect(code == rc::kOk, format("%s of %s answered code %u", p.insert ? "insert" : "delete",
                                     route_text(p.route).c_str(), code));
      if (p.insert)
        shadow_.insert(p.route);
      else
        shadow_.remove(p.route);
    }
    pending_.clear();
    shadow_.check();
  }

 private:
  struct Pending {
    CommandPtr command;
    kc::Route route;
    bool insert = true;
  };
  Env& env_;
  AlpmShadow& shadow_;
  std::vector<Pending> pending_;
};

// what an audit of an LPM table must return, from the model's routes and the shadow's pivots
struct LpmAuditWant {
  maint::AuditResult result;
  uint64_t care = ~uint64_t(0);
};

LpmAuditWant expected_audit(const Env& env, const AlpmShadow& shadow, int table) {
  LpmAuditWant want;
  want.result = maint::audit_lpm(env.model, table, 0, maint::kTableRows[table] - 1);
  if (table == maint::kTableL2) {
    want.result.live = static_cast<uint64_t>(shadow.pivots());
    want.result.crc_sum = 0;
    want.care = 0xFFFFFFFFull;
  }
  return want;
}

// audits of the whole table, with the tail taken from the test's own expectation
struct AuditDriver {
  Env& env;
  std::function<bool(const std::vector<uint64_t>&, kc::Receipt&, std::vector<TailBeat>&)> answer;
  uint64_t audits = 0;

  explicit AuditDriver(Env& e) : env(e) {
    // a full L3 audit takes 49,152 cycles with no receipt
    env.set_watchdog(120000);
    env.sb.extra_command = [this](const std::vector<uint64_t>& beats, kc::Receipt& want, std::vector<TailBeat>& tail) {
      if (beats.empty() || uint8_t(beats[0] >> 56) != maint::kOpAudit) return false;
      expect(static_cast<bool>(answer), "an AUDIT with no expectation set");
      ++audits;
      return answer(beats, want, tail);
    };
  }

  maint::AuditResult run(int table, bool check_only) {
    auto command = env.send(maint::cmd_audit(table, 0, maint::kTableRows[table] - 1, check_only, env.next_cookie()));
    env.wait_commands(400000);
    const ReceiptLog& log = env.receipt_of(command);
    expect(log.got.code == rc::kOk, format("AUDIT of %s answered code %u", maint::kTableNames[table], log.got.code));
    return maint::audit_result(env.sb, command);
  }
};

// routes clustered in a few vrfs of each family, so that buckets split and, after deletes, merge
std::vector<kc::Route> cluster_routes(Env& env, bool ipv6, uint16_t vrf, int count) {
  const uint64_t base = ipv6 ? (env.rng.u64() & ~0xffffffffull) : (env.rng.u32() & 0xffff0000u);
  const int base_length = ipv6 ? 32 : 16, width = ipv6 ? 64 : 32;
  std::vector<kc::Route> routes;
  std::set<std::pair<int, uint64_t>> seen;
  while (static_cast<int>(routes.size()) < count) {
    const int length = env.rng.range(base_length + 1, width);
    const uint64_t low = (1ull << (width - base_length)) - 1;
    const uint64_t address = kc::prefix_of(base | (env.rng.u64() & low), length, ipv6);
    if (!seen.insert({length, address}).second) continue;
    routes.push_back(make_route(ipv6, vrf, length, address, static_cast<uint16_t>(env.rng.u32())));
  }
  return routes;
}

void check_live(Env& env, AuditDriver& audits, const AlpmShadow& shadow, const std::string& step) {
  env.wait_commands();
  for (int table : {maint::kTableL2, maint::kTableL3, maint::kTableVrf}) {
    const LpmAuditWant want = expected_audit(env, shadow, table);
    audits.answer = [&env, want](const std::vector<uint64_t>& beats, kc::Receipt& r, std::vector<TailBeat>& tail) {
      r = maint::audit_header(env.model, beats);
      tail = {{want.result.beat(), want.care}};
      return true;
    };
    const maint::AuditResult got = audits.run(table, true);
    std::printf("audit_live_counts %s: %s %s (pivots v4 %d, v6 %d)\n", step.c_str(), maint::kTableNames[table],
                maint::describe(got).c_str(), shadow.pivots(false), shadow.pivots(true));
  }
  audits.answer = nullptr;
}

// live counts of L2, L3 and the vrf defaults after inserts, deletes, bucket splits and merges
void audit_live_counts(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts, 0.6);
  AlpmShadow shadow;
  Ledger ledger(env, shadow);
  AuditDriver audits(env);

  std::vector<uint16_t> vrfs;
  for (int v = 0; v < 8; ++v) vrfs.push_back(static_cast<uint16_t>(0x040 + 0x111 * v));
  t->vrfs = vrfs;
  std::vector<kc::Route> live;
  for (size_t v = 0; v < vrfs.size(); ++v) {
    const bool ipv6 = v % 3 == 2;
    for (const auto& r : cluster_routes(env, ipv6, vrfs[v], ipv6 ? 36 : 48)) live.push_back(r);
    live.push_back(make_route(ipv6, vrfs[v], 0, 0, static_cast<uint16_t>(env.rng.u32())));
  }
  for (const auto& r : live) {
    ledger.insert(r);
    throttle(env, 12);
  }
  ledger.settle();
  t->routes = live;
  expect(shadow.bucket_splits() > 8, format("only %ld bucket splits in the fill", shadow.bucket_splits()));
  expect(shadow.entry_splits() == 0, "the fill split an L1 entry, which this test keeps out");
  check_live(env, audits, shadow, "after the inserts");

  // deletes empty some buckets and merge others into their anchors
  std::vector<kc::Route> kept;
  for (const auto& r : live) {
    if (r.length > 0 && env.rng.chance(0.55)) {
      ledger.remove(r);
      throttle(env, 12);
    } else {
      kept.push_back(r);
    }
  }
  ledger.settle();
  const long merges = shadow.bucket_merges();
  expect(merges > 2, format("only %ld bucket merges in the deletes", merges));
  check_live(env, audits, shadow, "after the deletes");

  // new routes into the emptied ranges, then a whole vrf withdrawn
  for (size_t v = 0; v < vrfs.size(); v += 2) {
    for (const auto& r : cluster_routes(env, v % 3 == 2, vrfs[v], 20)) {
      if (std::any_of(kept.begin(), kept.end(), [&](const kc::Route& k) { return same_route(k, r); })) continue;
      kept.push_back(r);
      ledger.insert(r);
      throttle(env, 12);
    }
  }
  ledger.settle();
  t->routes = kept;
  std::vector<kc::Route> rest;
  for (const auto& r : kept) {
    if (r.vrf == vrfs[1] && r.length > 0)
      ledger.remove(r);
    else
      rest.push_back(r);
    throttle(env, 12);
  }
  ledger.settle();
  expect(shadow.entry_splits() == 0, "the churn split an L1 entry, which this test keeps out");
  check_live(env, audits, shadow, "after the second churn");
  std::printf("audit_live_counts: %ld bucket splits and %ld bucket merges by the policy, %llu audits\n",
              shadow.bucket_splits(), shadow.bucket_merges(), (unsigned long long)audits.audits);
  finish(env);
}

// a route slot and a pivot made uncorrectable, then cleared by a scrubbing audit that publishes the route set
// without them and recomputes the defaults copied from them
void audit_repair(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts, 0.7);
  AlpmShadow shadow;
  Ledger ledger(env, shadow);
  AuditDriver audits(env);

  // background routes in other vrfs, ipv4 only so that the ipv6 family is empty for the pivot case
  const uint16_t route_vrf = 0x2a5, pivot_vrf = 0x3c1;
  std::vector<kc::Route> background;
  for (uint16_t vrf : {0x011, 0x122, 0x233})
    for (const auto& r : cluster_routes(env, false, vrf, 24)) background.push_back(r);
  for (const auto& r : background) {
    ledger.insert(r);
    throttle(env, 12);
  }
  ledger.settle();
  t->routes = background;
  t->vrfs = {0x011, 0x122, 0x233, 0x344};

  // seventeen routes under one /16 split the vrf's bucket; the routes its own pivot kept are then deleted, which
  // removes that pivot and leaves the split pivot alone in the vrf
  const kc::Route fallback = make_route(false, route_vrf, 0, 0, 0x0d0d);
  ledger.insert(fallback);
  std::vector<kc::Route> crowd;
  std::set<uint64_t> used;
  while (crowd.size() < 17) {
    const uint64_t address = 0x0a010000u | (env.rng.u32() & 0xff00u);
    if (!used.insert(address).second) continue;
    crowd.push_back(make_route(false, route_vrf, 24, address, static_cast<uint16_t>(0x100 + crowd.size())));
  }
  for (const auto& r : crowd) ledger.insert(r);
  ledger.settle();
  expect(shadow.bucket_splits() > 0, "seventeen routes under one pivot did not split its bucket");
  // the policy's walk over the seventeen routes names the split pivot
  std::vector<kc_alpm::Prefix> crowd_keys;
  for (const auto& r : crowd) crowd_keys.push_back(AlpmShadow::prefix(r));
  kc_alpm::Prefix split_pivot;
  const bool walked = kc_alpm::heavyPath(
      crowd_keys, kc_alpm::truncate(crowd_keys[0], kc_alpm::kVrfBits), kc_alpm::kV4KeyBits,
      [](const kc_alpm::Prefix&, int c) { return c >= 1 && c <= 16 ? std::abs(2 * c - 17) : -1; }, split_pivot);
  expect(walked, "the walk over the crowd found no split node");
  std::vector<kc::Route> outside, under;
  for (const auto& r : crowd) {
    const kc_alpm::Prefix p = AlpmShadow::prefix(r);
    (kc_alpm::covers(split_pivot, p) ? under : outside).push_back(r);
  }
  expect(!under.empty() && under.size() <= 16 && !outside.empty(),
         format("the crowd splits as %zu under and %zu outside the split pivot", under.size(), outside.size()));
  const int pivots_before = shadow.pivots(false);
  for (const auto& r : outside) ledger.remove(r);
  ledger.settle();
  expect(shadow.pivots(false) < pivots_before, "deleting the routes of the vrf pivot did not remove it");

  // the covering route goes into a new bucket of its own, with the injection armed for slot 0 of that write, and
  // becomes the default of the split pivot; lookups keep away from the vrf until the scrub
  const kc::Route cover = make_route(false, route_vrf, 8, 0x0a000000, 0x0c0c);
  env.wait_commands();
  env.write(reg::kErrInjBits, reg::inj_bits(env.rng.range(0, 30), env.rng.range(31, 65)));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, maint::kTableL3, 0, true));
  ledger.insert(cover);
  ledger.settle();
  env.expect_reg(reg::kErrInjCtrl, 0, 1);

  const maint::AuditResult model_l3 = maint::audit_lpm(env.model, maint::kTableL3, 0, kc::kL3Rows - 1);
  audits.answer = [&env](const std::vector<uint64_t>& beats, kc::Receipt& r, std::vector<TailBeat>& tail) {
    r = maint::audit_header(env.model, beats);
    // the route may or may not sit in the injected slot, so only the uncorrectable count is compared here
    maint::AuditResult want;
    want.uncorrectable = 1;
    tail = {{want.beat(), 0xFFull}};
    return true;
  };
  const maint::AuditResult broken = audits.run(maint::kTableL3, true);
  const bool lost = broken.live + 1 == model_l3.live;
  maint::AuditResult want_broken = model_l3;
  want_broken.uncorrectable = 1;
  if (lost) {
    want_broken.live -= 1;
    want_broken.crc_sum -= maint::l3_digest(cover.length, static_cast<uint32_t>(cover.address), cover.nexthop);
  }
  expect(broken.beat() == want_broken.beat(),
         format("the check-only L3 audit returns %s, expected %s", maint::describe(broken).c_str(),
                maint::describe(want_broken).c_str()));
  std::printf("audit_repair: the injected L3 slot %s the covering route\n", lost ? "holds" : "does not hold");

  // the scrub clears the slot; when it held the route, the route leaves in one commit with the recomputed defaults
  audits.answer = [&env, &shadow, want_broken, lost, cover](const std::vector<uint64_t>& beats, kc::Receipt& r,
                                                              std::vector<TailBeat>& tail) {
    const kc::Receipt* seen = env.sb.resolving();
    expect(seen != nullptr, "the scrubbing audit was not resolved from its receipt");
    if (lost) {
      const kc::Receipt done = env.model.command(kc::cmd_lpm_delete(cover, 0));
      expect(done.code == rc::kOk, "the model could not withdraw the cleared route");
      shadow.remove(cover);
    } else if (seen->epoch == static_cast<uint16_t>(env.model.epoch() + 1)) {
      env.model.empty_commit();
    }
    r = maint::audit_header(env.model, beats);
    tail = {{want_broken.beat(), ~uint64_t(0)}};
    return true;
  };
  audits.run(maint::kTableL3, false);
  env.expect_reg(reg::kEpoch, env.model.epoch(), 0xffff);

  // every lookup of the vrf now equals the model, under the split pivot and outside it
  std::vector<kc::Route> aimed = background;
  aimed.insert(aimed.end(), under.begin(), under.end());
  aimed.push_back(cover);
  aimed.push_back(make_route(false, route_vrf, 16, 0x0a010000, 0));
  t->routes = aimed;
  t->vrfs.push_back(route_vrf);
  env.run(4000);
  const maint::AuditResult model_after = maint::audit_lpm(env.model, maint::kTableL3, 0, kc::kL3Rows - 1);
  audits.answer = [&env, model_after](const std::vector<uint64_t>& beats, kc::Receipt& r, std::vector<TailBeat>& tail) {
    r = maint::audit_header(env.model, beats);
    tail = {{model_after.beat(), ~uint64_t(0)}};
    return true;
  };
  audits.run(maint::kTableL3, true);
  if (lost) {
    ledger.insert(cover);
    ledger.settle();
    env.run(2000);
  }

  // the first ipv6 route takes slot 0 of the family's first L2 row, which the injection breaks
  const kc::Route v6_default = make_route(true, pivot_vrf, 0, 0, 0x0606);
  const kc::Route v6_route = make_route(true, pivot_vrf, 48, 0x20010db8abcd0000ull, 0x0648);
  ledger.insert(v6_default);
  ledger.settle();
  env.write(reg::kErrInjBits, reg::inj_bits(env.rng.range(0, 60), env.rng.range(61, 130)));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, maint::kTableL2, 0, true));
  ledger.insert(v6_route);
  ledger.settle();
  env.expect_reg(reg::kErrInjCtrl, 0, 1);
  kc::Model::TableFault fault;
  fault.table = maint::kTableL2;
  fault.broken = true;
  fault.ipv6 = true;
  fault.vrf = -1;
  fault.lost = 1;
  fault.lost_vrf = pivot_vrf;
  fault.lost_low = 1;
  fault.lost_high = 64;
  env.model.add_table_fault(fault);
  t->routes.push_back(v6_route);
  t->vrfs.push_back(pivot_vrf);
  env.run(3000);

  // the scrub clears the pivot, which takes its route out of the table in one commit
  maint::AuditResult l2_before;
  l2_before.live = static_cast<uint64_t>(shadow.pivots() - 1);
  l2_before.uncorrectable = 1;
  audits.answer = [&env, &shadow, l2_before, v6_route](const std::vector<uint64_t>& beats, kc::Receipt& r,
                                                       std::vector<TailBeat>& tail) {
    env.model.clear_table_faults();
    const kc::Receipt done = env.model.command(kc::cmd_lpm_delete(v6_route, 0));
    expect(done.code == rc::kOk, "the model could not withdraw the route of the cleared pivot");
    shadow.remove(v6_route);
    r = maint::audit_header(env.model, beats);
    tail = {{l2_before.beat(), 0xFFFFFFFFull}};
    return true;
  };
  // a lookup between the clear and the commit reads an empty pivot with no error flag, which the fault model
  // cannot tell apart, so the lookups pause over the scrub
  env.drain_lookups();
  audits.run(maint::kTableL2, false);
  env.expect_reg(reg::kEpoch, env.model.epoch(), 0xffff);
  env.lookups(table_source(env, t), 0.7);
  env.run(3000);
  maint::AuditResult l2_after;
  l2_after.live = static_cast<uint64_t>(shadow.pivots());
  audits.answer = [&env, l2_after](const std::vector<uint64_t>& beats, kc::Receipt& r, std::vector<TailBeat>& tail) {
    r = maint::audit_header(env.model, beats);
    tail = {{l2_after.beat(), 0xFFFFFFFFull}};
    return true;
  };
  audits.run(maint::kTableL2, true);

  // the family takes routes again
  ledger.insert(v6_route);
  ledger.settle();
  env.run(3000);
  audits.answer = nullptr;
  expect(counts.lpm_hit > 5000, "too few lookups hit routes");
  finish(env);
}

const TestRegistrar registrar{
    {"lpm_set_split_churn", lpm_set_split_churn, 1500000},
    {"audit_live_counts", audit_live_counts, 2000000},
    {"audit_repair", audit_repair, 2000000},
};

}  // namespace
}  // namespace tb
