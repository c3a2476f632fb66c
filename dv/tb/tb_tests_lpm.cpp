#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <iterator>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <unordered_map>
#include <utility>
#include <vector>

#include "tb_common.h"
#include "tb_tests.h"

namespace tb {
namespace {

int width_of(bool ipv6) { return ipv6 ? 64 : 32; }

bool covers(const kc::Route& route, uint64_t address) {
  if (route.length == 0) return true;
  const int shift = width_of(route.ipv6) - route.length;
  return ((address & family_mask(route.ipv6)) >> shift) == (route.address >> shift);
}

std::string route_text(const kc::Route& r) {
  if (r.ipv6)
    return format("vrf 0x%03x %016llx/%d", r.vrf, (unsigned long long)r.address, r.length);
  return format("vrf 0x%03x %u.%u.%u.%u/%d", r.vrf, unsigned(r.address >> 24) & 255, unsigned(r.address >> 16) & 255,
                unsigned(r.address >> 8) & 255, unsigned(r.address) & 255, r.length);
}

// routes held by the test, from the receipts of its own commands
class RouteBook {
 public:
  explicit RouteBook(Env& env) : env_(env) {}

  CommandPtr insert(const kc::Route& r) {
    CommandPtr c = lpm_insert(env_, r);
    pending_[c.get()] = {r, true};
    ++sent_;
    return c;
  }

  CommandPtr remove(const kc::Route& r) {
    CommandPtr c = lpm_delete(env_, r);
    pending_[c.get()] = {r, false};
    ++sent_;
    return c;
  }

  void begin() { env_.send(kc::cmd_begin(false, env_.next_cookie())); }
  void commit() { commits_.push_back(env_.send(kc::cmd_commit(env_.next_cookie()))); }

  // receipts in command order, so changes apply in the order the block made them
  void take_receipts() {
    const auto& receipts = env_.sb.receipts();
    for (; scanned_ < receipts.size(); ++scanned_) {
      const ReceiptLog& log = receipts[scanned_];
      auto found = pending_.find(log.command.get());
      if (found == pending_.end()) continue;
      const Change change = found->second;
      pending_.erase(found);
      const uint8_t code = log.got.code;
      if (code == rc::kTableFull || code == rc::kTxnTooLarge) {
        if (refusals_ == 0)
          first_refusal_ = format("%s of %s answered %s in cycle %llu with %zu routes held",
                                  change.insert ? "insert" : "delete", route_text(change.route).c_str(),
                                  code_name(code), (unsigned long long)log.taken, size());
        ++refusals_;
      }
      if (code != rc::kOk) continue;
      ++done_;
      auto& vrf = table_[{change.route.ipv6, change.route.vrf}];
      const auto key = std::make_pair(change.route.length, change.route.address);
      if (change.insert)
        vrf[key] = change.route.nexthop;
      else
        vrf.erase(key);
      if (vrf.empty()) table_.erase({change.route.ipv6, change.route.vrf});
    }
  }

  size_t size() const {
    size_t n = 0;
    for (const auto& [vrf, routes] : table_) n += routes.size();
    return n;
  }

  std::vector<kc::Route> held() const {
    std::vector<kc::Route> all;
    for (const auto& [vrf, routes] : table_)
      for (const auto& [key, nexthop] : routes)
        all.push_back(make_route(vrf.first, vrf.second, key.first, key.second, nexthop));
    return all;
  }

  std::vector<kc::Route> held_in(bool ipv6, uint16_t vrf) const {
    std::vector<kc::Route> all;
    auto found = table_.find({ipv6, vrf});
    if (found == table_.end()) return all;
    for (const auto& [key, nexthop] : found->second)
      all.push_back(make_route(ipv6, vrf, key.first, key.second, nexthop));
    return all;
  }

  bool holds(const kc::Route& r) const {
    auto found = table_.find({r.ipv6, r.vrf});
    return found != table_.end() && found->second.count({r.length, r.address});
  }

  // linear scan of the vrf
  kc::Route longest(bool ipv6, uint16_t vrf, uint64_t address) const {
    kc::Route best;
    best.length = -1;
    auto found = table_.find({ipv6, vrf});
    if (found == table_.end()) return best;
    for (const auto& [key, nexthop] : found->second) {
      const kc::Route r = make_route(ipv6, vrf, key.first, key.second, nexthop);
      if (r.length > best.length && covers(r, address)) best = r;
    }
    return best;
  }

  // lookups accepted inside the window see one settled route set
  void check(const InFlight& f, const kc::Record& got) {
    if (got.init_miss || f.accepted < window_start_ || f.accepted >= window_end_) return;
    const kc::Profile& p = env_.sb.profile(f.lookup.profile);
    if (!p.lpm_enable) return;
    const kc::LpmKey key = kc::lpm_key(p, f.lookup.pv);
    const kc::Route best = longest(key.ipv6, key.vrf, key.address);
    const bool hit = best.length >= 0;
    bool source_ok = got.lpm_source == kc::kLpmMiss;
    if (hit && best.length == 0) source_ok = got.lpm_source == kc::kLpmVrfDefault;
    if (hit && best.length > 0) source_ok = got.lpm_source >= kc::kLpmRoute && got.lpm_source <= kc::kLpmL1Default;
    if (got.lpm_hit != hit || got.lpm_nexthop != (hit ? best.nexthop : 0) || !source_ok || got.lpm_err) {
      const kc::Route probe = make_route(key.ipv6, key.vrf, width_of(key.ipv6), key.address, 0);
      const std::string want = hit ? format("%s next hop 0x%04x", route_text(best).c_str(), best.nexthop) : "a miss";
      throw TestFail(format("lookup of %s accepted in cycle %llu: hit %d source %d next hop 0x%04x, the route scan "
                            "gives %s",
                            route_text(probe).c_str(), (unsigned long long)f.accepted, got.lpm_hit, got.lpm_source,
                            got.lpm_nexthop, want.c_str()));
    }
    ++checked_;
    if (hit) ++source_[got.lpm_source];
  }

  // drain the commands, then check every lookup of a quiet stretch against the scan
  void quiet_check(uint64_t cycles) {
    env_.wait_commands(2000000);
    take_receipts();
    expect(pending_.empty(), format("%zu route commands have no receipt", pending_.size()));
    expect(env_.model.route_count() == size(),
           format("the test holds %zu routes and the model %zu", size(), env_.model.route_count()));
    env_.run(64);
    const uint64_t before = checked_;
    window_start_ = env_.cycle();
    window_end_ = kNever;
    env_.run(cycles);
    window_end_ = env_.cycle();
    env_.run(40);
    expect(checked_ - before > cycles / 4,
           format("only %llu lookups checked in a quiet stretch of %llu cycles",
                  (unsigned long long)(checked_ - before), (unsigned long long)cycles));
  }

  // refusals far below capacity are failures, reported by the first one
  void expect_no_refusals() {
    take_receipts();
    expect(refusals_ == 0, format("%zu route commands refused, the first: %s", refusals_, first_refusal_.c_str()));
    for (const auto& c : commits_) {
      const uint8_t code = env_.receipt_of(c).got.code;
      expect(code == rc::kOk, format("COMMIT answered %s", code_name(code)));
    }
    expect_quiet_tables(env_);
  }

  uint64_t checked() const { return checked_; }
  uint64_t done() const { return done_; }
  uint64_t sent() const { return sent_; }
  uint64_t answered_by(int source) const { return source_[source]; }

 private:
  struct Change {
    kc::Route route;
    bool insert = true;
  };

  Env& env_;
  std::map<std::pair<bool, uint16_t>, std::map<std::pair<int, uint64_t>, uint16_t>> table_;
  std::unordered_map<const Command*, Change> pending_;
  std::vector<CommandPtr> commits_;
  size_t scanned_ = 0;
  size_t refusals_ = 0;
  std::string first_refusal_;
  uint64_t window_start_ = kNever, window_end_ = kNever;
  uint64_t checked_ = 0;
  uint64_t sent_ = 0, done_ = 0;
  uint64_t source_[5] = {};
};

// lookups aimed at routes (held or gone), at the edges of their ranges and at nearby vrfs
struct Aim {
  std::vector<kc::Route> routes;
  std::vector<uint16_t> vrfs;
  double edge_share = 0.1, neighbour_share = 0.1, random_share = 0.05;
};

uint64_t edge_address(const kc::Route& r, Rng& rng) {
  const uint64_t low = r.length == 0 ? family_mask(r.ipv6)
                                     : (r.length >= width_of(r.ipv6) ? 0 : (1ull << (width_of(r.ipv6) - r.length)) - 1);
  const uint64_t first = r.address, last = (r.address | low) & family_mask(r.ipv6);
  switch (rng.range(0, 3)) {
    case 0: return first;
    case 1: return last;
    case 2: return (first - 1) & family_mask(r.ipv6);
    default: return (last + 1) & family_mask(r.ipv6);
  }
}

PvDriver::Source aim_source(std::shared_ptr<Aim> aim) {
  return [aim](Rng& rng, Lookup& out) {
    out.pv = random_pv(rng);
    bool ipv6 = rng.chance(0.5);
    uint16_t vrf = static_cast<uint16_t>(rng.range(0, 0xfff));
    if (!aim->vrfs.empty()) vrf = aim->vrfs[rng.range(0, aim->vrfs.size() - 1)];
    uint64_t address = rng.u64() & family_mask(ipv6);
    if (!aim->routes.empty() && !rng.chance(aim->random_share)) {
      const kc::Route& r = aim->routes[rng.range(0, aim->routes.size() - 1)];
      ipv6 = r.ipv6;
      vrf = r.vrf;
      address = rng.chance(aim->edge_share) ? edge_address(r, rng) : address_in(r, rng);
      if (rng.chance(aim->neighbour_share)) vrf = static_cast<uint16_t>((vrf ^ (1u << rng.range(0, 11))) & 0xfff);
    }
    put_route_bytes(out.pv, vrf, address, ipv6);
    if (ipv6)
      out.profile = static_cast<uint8_t>(rng.chance(0.2) ? kAclWide : kLpm6);
    else
      out.profile = static_cast<uint8_t>(rng.chance(0.2) ? kAclNarrow : kLpm4);
    return true;
  };
}

// table profiles and counters, then the aimed lookups with the scan check beside the scoreboard
std::shared_ptr<Aim> lpm_setup(Env& env, ResultCounts& counts, RouteBook& book) {
  table_setup(env, counts);
  auto counting = env.sb.on_result;
  env.sb.on_result = [counting, &book](const InFlight& f, const kc::Record& r) {
    counting(f, r);
    book.check(f, r);
  };
  auto aim = std::make_shared<Aim>();
  env.lookups(aim_source(aim), 1.0);
  return aim;
}

void print_sources(const char* name, const RouteBook& book, uint64_t start, uint64_t end) {
  std::printf("%s: %llu lookups scanned (route %llu, pivot default %llu, L1 default %llu, VRF default %llu) in %llu "
              "cycles, %llu route commands of which %llu answered OK\n",
              name, (unsigned long long)book.checked(), (unsigned long long)book.answered_by(kc::kLpmRoute),
              (unsigned long long)book.answered_by(kc::kLpmL2Default),
              (unsigned long long)book.answered_by(kc::kLpmL1Default),
              (unsigned long long)book.answered_by(kc::kLpmVrfDefault), (unsigned long long)(end - start),
              (unsigned long long)book.sent(), (unsigned long long)book.done());
}

// a few routes in each of hundreds of vrfs of both families, over the whole vrf range
void lpm_vrfs(Env& env) {
  env.start();
  ResultCounts counts;
  RouteBook book(env);
  auto aim = lpm_setup(env, counts, book);
  const uint64_t start = env.cycle();
  env.cmd.set_timing(0.1, 3, 0.05, 2);
  env.sink.set_ready(0.9);

  // vrf numbers: both ends, a dense run, and the rest spread out
  std::set<uint16_t> v4, v6;
  for (uint16_t v : {0, 1, 0x7ff, 0x800, 0xffe, 0xfff}) v4.insert(v), v6.insert(v);
  for (uint16_t v = 0x400; v < 0x440; ++v) (v % 3 ? v4 : v6).insert(v);
  while (v4.size() < 200) v4.insert(static_cast<uint16_t>(env.rng.range(0, 0xfff)));
  while (v6.size() < 110) {
    // a share of the ipv6 vrfs also hold ipv4 routes
    if (env.rng.chance(0.3))
      v6.insert(*std::next(v4.begin(), env.rng.range(0, v4.size() - 1)));
    else
      v6.insert(static_cast<uint16_t>(env.rng.range(0, 0xfff)));
  }
  aim->vrfs.assign(v4.begin(), v4.end());
  aim->vrfs.insert(aim->vrfs.end(), v6.begin(), v6.end());
  aim->neighbour_share = 0.15;

  // 1 to 4 routes a vrf, some short enough to cover most of the vrf, some vrfs with a default
  auto routes_for = [&](uint16_t vrf, bool ipv6) {
    std::vector<kc::Route> routes;
    const int count = env.rng.range(1, 4);
    for (int n = 0; n < count; ++n) {
      int length = RouteGen::length(env.rng, ipv6);
      if (env.rng.chance(0.15)) length = env.rng.range(1, 4);
      if (!routes.empty() && env.rng.chance(0.3)) {
        const kc::Route& parent = routes[env.rng.range(0, routes.size() - 1)];
        length = std::min(width_of(ipv6), parent.length + env.rng.range(1, 12));
        routes.push_back(
            make_route(ipv6, vrf, length, address_in(parent, env.rng), static_cast<uint16_t>(env.rng.u32())));
        continue;
      }
      routes.push_back(make_route(ipv6, vrf, length, env.rng.u64(), static_cast<uint16_t>(env.rng.u32())));
    }
    if (env.rng.chance(0.1)) routes.push_back(make_route(ipv6, vrf, 0, 0, static_cast<uint16_t>(env.rng.u32())));
    return routes;
  };
  std::vector<kc::Route> plan;
  for (uint16_t v : v4)
    for (const auto& r : routes_for(v, false)) plan.push_back(r);
  for (uint16_t v : v6)
    for (const auto& r : routes_for(v, true)) plan.push_back(r);
  for (size_t i = plan.size(); i > 1; --i) std::swap(plan[i - 1], plan[env.rng.range(0, i - 1)]);
  aim->routes = plan;

  // fill
  for (const auto& r : plan) {
    book.insert(r);
    throttle(env, env.rng.range(2, 24));
  }
  book.quiet_check(3000);

  // churn: single deletes, whole vrfs emptied, new routes and vrfs, next-hop changes, some in transactions
  for (int n = 0; n < 400; ++n) {
    book.take_receipts();
    const bool in_txn = env.rng.chance(0.15);
    if (in_txn) book.begin();
    const int commands = in_txn ? env.rng.range(2, 8) : 1;
    for (int k = 0; k < commands; ++k) {
      const std::vector<kc::Route> held = book.held();
      const int choice = env.rng.range(0, 99);
      if (choice < 35 && !held.empty()) {
        book.remove(held[env.rng.range(0, held.size() - 1)]);
      } else if (choice < 45 && !held.empty()) {
        const kc::Route& victim = held[env.rng.range(0, held.size() - 1)];
        for (const auto& r : book.held_in(victim.ipv6, victim.vrf)) book.remove(r);
      } else if (choice < 85) {
        const bool ipv6 = env.rng.chance(0.35);
        uint16_t vrf = static_cast<uint16_t>(env.rng.range(0, 0xfff));
        if (env.rng.chance(0.5)) vrf = aim->vrfs[env.rng.range(0, aim->vrfs.size() - 1)];
        for (const auto& r : routes_for(vrf, ipv6)) {
          book.insert(r);
          aim->routes.push_back(r);
        }
        aim->vrfs.push_back(vrf);
      } else if (!held.empty()) {
        kc::Route r = held[env.rng.range(0, held.size() - 1)];
        r.nexthop = static_cast<uint16_t>(env.rng.u32());
        book.insert(r);
      }
    }
    if (in_txn) book.commit();
    if (aim->routes.size() > 4000) aim->routes.erase(aim->routes.begin(), aim->routes.begin() + 500);
    throttle(env, env.rng.range(2, 24));
    if (n % 100 == 99) book.quiet_check(1000);
  }
  book.quiet_check(2000);

  // empty most vrfs, so that their pivots go, then refill a few
  book.take_receipts();
  std::vector<kc::Route> held = book.held();
  for (const auto& r : held) {
    if (r.vrf % 5 == 0) continue;
    book.remove(r);
    throttle(env, 24);
  }
  book.quiet_check(2000);
  for (int n = 0; n < 60; ++n) {
    const uint16_t vrf = aim->vrfs[env.rng.range(0, aim->vrfs.size() - 1)];
    for (const auto& r : routes_for(vrf, env.rng.chance(0.4))) {
      book.insert(r);
      aim->routes.push_back(r);
    }
    throttle(env, 16);
  }
  book.quiet_check(2000);

  print_sources("lpm_vrfs", book, start, env.cycle());
  book.expect_no_refusals();
  expect(counts.lpm_hit > 20000 && counts.lpm_miss > 2000 && counts.lpm_default > 200,
         format("lookups did not spread: %llu hits, %llu misses, %llu default hits", (unsigned long long)counts.lpm_hit,
                (unsigned long long)counts.lpm_miss, (unsigned long long)counts.lpm_default));
}

// chains of nested prefixes in one vrf, so that buckets and L1 entries split, and then deleted down to empty
void lpm_nested(Env& env) {
  env.start();
  ResultCounts counts;
  RouteBook book(env);
  auto aim = lpm_setup(env, counts, book);
  const uint64_t start = env.cycle();
  env.cmd.set_timing(0.05, 2, 0.02, 2);
  env.sink.set_ready(0.95);
  const uint16_t vrf = 0x2a5;
  aim->vrfs = {vrf, vrf ^ 1, vrf ^ 0x100};
  aim->random_share = 0.1;
  aim->neighbour_share = 0.05;

  // ipv4 /8 to /32 chains and ipv6 /0 to /64 chains, with branches off random links
  std::vector<kc::Route> plan;
  for (int chain = 0; chain < 24; ++chain) {
    const uint64_t address = env.rng.u64();
    for (int length = 8; length <= 32; ++length)
      if (length % 4 == 0 || env.rng.chance(0.5)) plan.push_back(make_route(false, vrf, length, address, 0));
  }
  for (int chain = 0; chain < 6; ++chain) {
    const uint64_t address = env.rng.u64();
    for (int length = 0; length <= 64; ++length)
      if (length == 0 || length % 8 == 0 || env.rng.chance(0.4))
        plan.push_back(make_route(true, vrf, length, address, 0));
  }
  const size_t chains = plan.size();
  while (plan.size() < 1500) {
    const kc::Route& parent = plan[env.rng.range(0, plan.size() - 1)];
    const int width = width_of(parent.ipv6);
    if (parent.length >= width) continue;
    const int length = std::min(width, parent.length + env.rng.range(1, parent.ipv6 ? 12 : 6));
    plan.push_back(make_route(parent.ipv6, vrf, length, address_in(parent, env.rng), 0));
  }
  for (auto& r : plan) r.nexthop = static_cast<uint16_t>(env.rng.u32());
  for (size_t i = plan.size(); i > 1; --i) std::swap(plan[i - 1], plan[env.rng.range(0, i - 1)]);
  aim->routes = plan;
  std::printf("lpm_nested: %zu routes, %zu of them in chains\n", plan.size(), chains);

  // transactions of 1 to 12 changes
  auto batch = [&](const std::vector<kc::Route>& routes, bool insert) {
    size_t i = 0;
    while (i < routes.size()) {
      const size_t n = std::min(routes.size() - i, static_cast<size_t>(env.rng.range(1, 12)));
      book.begin();
      for (size_t k = 0; k < n; ++k) insert ? book.insert(routes[i + k]) : book.remove(routes[i + k]);
      book.commit();
      i += n;
      throttle(env, env.rng.range(4, 40));
    }
  };
  batch(plan, true);
  book.quiet_check(3000);

  // random inserts, modifies and deletes
  for (int round = 0; round < 2; ++round) {
    book.take_receipts();
    std::vector<kc::Route> held = book.held();
    std::vector<kc::Route> changes;
    for (int n = 0; n < 120 && !held.empty(); ++n) {
      const size_t i = env.rng.range(0, held.size() - 1);
      kc::Route r = held[i];
      if (env.rng.chance(0.5)) {
        changes.push_back(r);
        held[i] = held.back();
        held.pop_back();
      } else if (env.rng.chance(0.3)) {
        r.nexthop = static_cast<uint16_t>(env.rng.u32());
        changes.push_back(r);
      } else if (r.length < width_of(r.ipv6)) {
        kc::Route child = make_route(r.ipv6, vrf, std::min(width_of(r.ipv6), r.length + env.rng.range(1, 8)),
                                     address_in(r, env.rng), static_cast<uint16_t>(env.rng.u32()));
        changes.push_back(child);
        aim->routes.push_back(child);
      }
    }
    // deletes and inserts interleaved inside each transaction
    size_t i = 0;
    while (i < changes.size()) {
      const size_t n = std::min(changes.size() - i, static_cast<size_t>(env.rng.range(1, 12)));
      book.begin();
      for (size_t k = 0; k < n; ++k) {
        const kc::Route& r = changes[i + k];
        const bool gone = std::none_of(held.begin(), held.end(), [&](const kc::Route& h) { return same_route(h, r); });
        if (gone && book.holds(r))
          book.remove(r);
        else
          book.insert(r);
      }
      book.commit();
      i += n;
      throttle(env, env.rng.range(4, 40));
    }
    book.quiet_check(1500);
  }

  // down to empty in random order, the chains included
  book.take_receipts();
  std::vector<kc::Route> held = book.held();
  for (size_t i = held.size(); i > 1; --i) std::swap(held[i - 1], held[env.rng.range(0, i - 1)]);
  batch(held, false);
  book.quiet_check(2000);
  expect(book.size() == 0 && env.model.route_count() == 0, format("%zu routes left after deleting all", book.size()));

  // every bucket is free again, so the split can move to either end and back
  for (int row : {6144, 0, 3072}) {
    auto split = env.send(kc::cmd_set_split(row, env.next_cookie()));
    env.wait_commands();
    const uint8_t code = env.receipt_of(split).got.code;
    expect(code == rc::kOk, format("SET_SPLIT %d over an emptied table answered %s", row, code_name(code)));
  }

  // and the freed rows and entries take a new set
  std::vector<kc::Route> again(plan.begin(), plan.begin() + 150);
  for (auto& r : again) r.nexthop = static_cast<uint16_t>(env.rng.u32());
  batch(again, true);
  book.quiet_check(2000);

  print_sources("lpm_nested", book, start, env.cycle());
  book.expect_no_refusals();
  expect(counts.lpm_hit > 20000 && counts.lpm_default > 100,
         format("lookups did not spread: %llu hits, %llu default hits", (unsigned long long)counts.lpm_hit,
                (unsigned long long)counts.lpm_default));
}

// covering routes come and go above split buckets, beside /0, /32 and /64 routes
void lpm_defaults(Env& env) {
  env.start();
  ResultCounts counts;
  RouteBook book(env);
  auto aim = lpm_setup(env, counts, book);
  const uint64_t start = env.cycle();
  env.cmd.set_timing(0.05, 2, 0.02, 2);
  env.sink.set_ready(0.95);
  const uint16_t vrf = 0x155, hosts = 0x156;
  aim->vrfs = {vrf, hosts};
  aim->edge_share = 0.2;
  aim->neighbour_share = 0.02;

  // covering chain above a crowded /12 (ipv4) and /32 (ipv6)
  const uint64_t v4_base = 0x0a100000ull, v6_base = 0x20010db800000000ull;
  std::vector<kc::Route> cover = {
      make_route(false, vrf, 8, v4_base, 0x108),      make_route(false, vrf, 12, v4_base, 0x112),
      make_route(false, vrf, 14, v4_base, 0x114),     make_route(false, vrf, 17, v4_base | 0x80000, 0x117),
      make_route(false, vrf, 19, v4_base | 0x40000, 0x119), make_route(true, vrf, 16, v6_base, 0x216),
      make_route(true, vrf, 32, v6_base, 0x232),      make_route(true, vrf, 40, v6_base | 0x0000ff0000000000ull, 0x240),
  };
  const kc::Route v4_default = make_route(false, vrf, 0, 0, 0x100), v6_default = make_route(true, vrf, 0, 0, 0x200);

  // sparse long routes under the covering chain, so that most addresses there fall back to a default
  std::vector<kc::Route> leaves;
  const kc::Route v4_region = make_route(false, vrf, 12, v4_base, 0), v6_region = make_route(true, vrf, 32, v6_base, 0);
  while (leaves.size() < 1200) {
    const bool ipv6 = leaves.size() % 4 == 3;
    const int length = ipv6 ? env.rng.range(44, 64) : env.rng.range(22, 32);
    leaves.push_back(make_route(ipv6, vrf, length, address_in(ipv6 ? v6_region : v4_region, env.rng),
                                static_cast<uint16_t>(env.rng.u32())));
  }

  // hosts: /0 beside /32 and /64 routes, looked up at and next to their addresses
  std::vector<kc::Route> host_routes;
  for (int n = 0; n < 24; ++n) {
    const bool ipv6 = n % 2;
    host_routes.push_back(make_route(ipv6, hosts, width_of(ipv6), env.rng.u64(), static_cast<uint16_t>(0x400 + n)));
  }
  const kc::Route host_v4_default = make_route(false, hosts, 0, 0, 0x300);
  const kc::Route host_v6_default = make_route(true, hosts, 0, 0, 0x380);

  aim->routes = cover;
  aim->routes.insert(aim->routes.end(), leaves.begin(), leaves.end());
  aim->routes.insert(aim->routes.end(), host_routes.begin(), host_routes.end());
  for (int n = 0; n < 900; ++n) aim->routes.push_back(cover[n % cover.size()]);

  // the leaves first and the covering routes after them, so defaults are set on split buckets
  for (const auto& r : host_routes) book.insert(r);
  book.insert(host_v4_default);
  book.insert(host_v6_default);
  for (const auto& r : leaves) {
    book.insert(r);
    throttle(env, env.rng.range(4, 32));
  }
  book.quiet_check(1500);
  for (const auto& r : cover) book.insert(r);
  book.insert(v4_default);
  book.insert(v6_default);
  book.quiet_check(3000);

  // each covering route leaves, changes next hop and returns, with every other step between
  auto step = [&](const std::function<void()>& change, uint64_t cycles) {
    change();
    book.quiet_check(cycles);
  };
  for (size_t i = 0; i < cover.size(); ++i) {
    kc::Route r = cover[i];
    step([&] { book.remove(r); }, 800);
    r.nexthop = static_cast<uint16_t>(r.nexthop + 0x1000);
    step([&] { book.insert(r); }, 600);
    r.nexthop = static_cast<uint16_t>(r.nexthop + 0x1000);
    step([&] { book.insert(r); }, 600);
  }

  // the whole chain out, longest first, then back shortest first, with the vrf default changing between
  std::vector<kc::Route> held_cover = cover;
  for (auto it = held_cover.rbegin(); it != held_cover.rend(); ++it) step([&] { book.remove(*it); }, 400);
  step([&] {
    kc::Route d = v4_default;
    d.nexthop = 0x1a0;
    book.insert(d);
    d = v6_default;
    d.nexthop = 0x2a0;
    book.insert(d);
  }, 800);
  step([&] {
    book.remove(v4_default);
    book.remove(v6_default);
  }, 800);
  for (auto& r : held_cover) {
    r.nexthop = static_cast<uint16_t>(r.nexthop ^ 0x0800);
    step([&] { book.insert(r); }, 400);
  }

  // the same changes grouped, so one commit moves several defaults at once
  for (int round = 0; round < 8; ++round) {
    step([&] {
      book.begin();
      for (auto& r : held_cover) {
        if (env.rng.chance(0.4)) continue;
        if (book.holds(r)) {
          if (env.rng.chance(0.5)) {
            book.remove(r);
            continue;
          }
          r.nexthop = static_cast<uint16_t>(env.rng.u32());
        }
        book.insert(r);
      }
      kc::Route d = env.rng.chance(0.5) ? v4_default : v6_default;
      d.nexthop = static_cast<uint16_t>(env.rng.u32());
      if (env.rng.chance(0.3))
        book.remove(d);
      else
        book.insert(d);
      book.commit();
    }, 600);
  }

  // host defaults change while the /32 and /64 routes stay
  for (int round = 0; round < 4; ++round) {
    step([&] {
      kc::Route d = round % 2 ? host_v6_default : host_v4_default;
      d.nexthop = static_cast<uint16_t>(0x500 + round);
      if (round == 2)
        book.remove(d);
      else
        book.insert(d);
      const kc::Route& h = host_routes[env.rng.range(0, host_routes.size() - 1)];
      book.remove(h);
      book.insert(h);
    }, 500);
  }

  // leaves leave under the covering routes, so buckets empty and pivots go
  book.take_receipts();
  for (size_t i = 0; i < leaves.size(); i += 2) {
    book.remove(leaves[i]);
    throttle(env, 24);
  }
  book.quiet_check(2000);

  print_sources("lpm_defaults", book, start, env.cycle());
  book.expect_no_refusals();
  // a covering route sits in another bucket than the pivots under it, so those lookups need a pivot or L1 default
  expect(book.answered_by(kc::kLpmL2Default) > 0 && book.answered_by(kc::kLpmL1Default) > 0,
         format("no pivot or no L1 default answered: %llu and %llu lookups",
                (unsigned long long)book.answered_by(kc::kLpmL2Default),
                (unsigned long long)book.answered_by(kc::kLpmL1Default)));
  expect(counts.lpm_hit > 20000 && counts.lpm_miss > 100 && counts.lpm_default > 1000,
         format("lookups did not spread: %llu hits, %llu misses, %llu default hits", (unsigned long long)counts.lpm_hit,
                (unsigned long long)counts.lpm_miss, (unsigned long long)counts.lpm_default));
}

// the split moves both ways over live buckets of both families under traffic, each move within the room beyond
// the new split; then a move that leaves no room for the live ipv6 buckets is refused with the split unchanged
void lpm_split_evac(Env& env) {
  env.start();
  ResultCounts counts;
  SplitRoutes routes(env, counts, 0x300, 7);

  // before each move a bucket of the evacuated family is planted in a vrf of its own, where the placement rules put
  // it inside the rows that change family. An ipv6 route in a new vrf takes the lowest free ipv6 row, and fewer
  // than 400 routes are inserted before the move to 5,900. The 17th ipv4 route of a new vrf splits its bucket, and
  // the vrf pivot keeps at least one route in the second new bucket at the highest free ipv4 row. Planted routes
  // are never deleted, so every move must evacuate.
  struct Move {
    int row;
    bool ipv6;
  };
  const Move moves[] = {{1024, false}, {5500, true}, {5900, true}, {4000, false}, {2500, false}, {3000, true}};
  uint16_t vrf = 0x600;
  for (const auto& m : moves) {
    std::set<uint64_t> used;
    const int planted = m.ipv6 ? 1 : 17;
    while (static_cast<int>(used.size()) < planted) {
      const kc::Route r = make_route(m.ipv6, vrf, m.ipv6 ? 48 : 24, env.rng.u64(),
                                     static_cast<uint16_t>(env.rng.u32()));
      if (!used.insert(r.address).second) continue;
      routes.traffic->routes.push_back(r);
      lpm_insert(env, r);
      throttle(env, 16);
    }
    routes.traffic->vrfs.push_back(vrf++);
    env.wait_commands();

    const uint16_t committed = env.model.epoch();
    const kc::Receipt got = env.receipt_of(routes.move(m.row)).got;
    expect(got.code == rc::kOk && got.epoch == static_cast<uint16_t>(committed + 1),
           format("SET_SPLIT %d over a live %s bucket answered %s with epoch 0x%x, expected OK with epoch 0x%x",
                  m.row, m.ipv6 ? "IPv6" : "IPv4", code_name(got.code), got.epoch, (committed + 1) & 0xffff));
    expect(env.read(KC_REG_LPM_SPLIT) == static_cast<uint32_t>(m.row),
           format("LPM_SPLIT 0x%x after SET_SPLIT %d", env.read(KC_REG_LPM_SPLIT), m.row));
  }
  expect_quiet_tables(env);

  // every row to ipv4 while ipv6 buckets are live: refused, nothing moves and the epoch stays
  const uint16_t committed = env.model.epoch();
  auto full = env.send(kc::cmd_set_split(6144, env.next_cookie()));
  env.wait_commands();
  env.run(300);
  const kc::Receipt got = env.receipt_of(full).got;
  expect(got.code == rc::kTableFull && got.epoch == committed,
         format("SET_SPLIT 6144 over live IPv6 buckets answered %s with epoch 0x%x, expected TABLE_FULL with 0x%x",
                code_name(got.code), got.epoch, committed));
  expect(env.read(KC_REG_LPM_SPLIT) == 3000u && env.model.split() == 3000, "a refused SET_SPLIT moved the split");
  std::printf("lpm_split_evac: %llu of %zu SET_SPLIT commands moved live buckets\n",
              (unsigned long long)env.model.split_moves(), std::size(moves));
  expect(env.model.split_moves() == std::size(moves), "the model counted fewer moves than the receipts showed");
  expect(counts.lpm_hit > 10000, "too few lookups hit routes");
}

const TestRegistrar registrar{
    {"lpm_split_evac", lpm_split_evac, 600000},
    {"lpm_vrfs", lpm_vrfs, 1500000},
    {"lpm_nested", lpm_nested, 2000000},
    {"lpm_defaults", lpm_defaults, 1500000},
};

}  // namespace
}  // namespace tb
