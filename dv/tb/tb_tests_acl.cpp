#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <numeric>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_tables.h"
#include "tb_tests.h"

namespace tb {
namespace {

// banks per group by the capacity rule: one each, then one at a time to the highest planned rules per bank,
// the lowest group on a tie
std::vector<int> banks_for_plan(const std::vector<int>& planned) {
  const int groups = static_cast<int>(planned.size());
  std::vector<int> banks(groups, 1);
  for (int left = kc::kAclBanks - groups; left > 0; --left) {
    int best = 0;
    for (int g = 1; g < groups; ++g)
      if (static_cast<int64_t>(planned[g]) * banks[best] > static_cast<int64_t>(planned[best]) * banks[g]) best = g;
    ++banks[best];
  }
  return banks;
}

std::string describe_banks(const std::vector<int>& banks) {
  std::map<int, int, std::greater<int>> runs;
  for (int n : banks) ++runs[n];
  std::string text;
  for (const auto& [size, groups] : runs) text += format("%s%d x %d", text.empty() ? "" : ", ", groups, size);
  return text;
}

// groups of the plan with their banks taken from a shuffled bank order, so that bank masks are not runs
std::vector<kc::AclGroupCfg> plan_groups(Env& env, const std::vector<int>& banks, const std::vector<bool>& wide,
                                         const std::vector<kc::Bits>& masks) {
  std::vector<int> order(kc::kAclBanks);
  std::iota(order.begin(), order.end(), 0);
  for (size_t i = order.size(); i > 1; --i) std::swap(order[i - 1], order[env.rng.range(0, i - 1)]);
  std::vector<kc::AclGroupCfg> groups;
  size_t next = 0;
  for (size_t g = 0; g < banks.size(); ++g) {
    kc::AclGroupCfg cfg;
    cfg.group = static_cast<int>(g);
    cfg.wide = wide[g];
    cfg.mask = bits_and(masks[g], key_width_mask(wide[g]));
    cfg.seed = env.rng.u32();
    for (int b = 0; b < banks[g]; ++b) cfg.bank_mask |= 1u << order[next++];
    groups.push_back(cfg);
  }
  return groups;
}

// a mask per group, each width and mask used once
std::vector<kc::Bits> distinct_masks(Env& env, const std::vector<bool>& wide, int low_bytes, int high_bytes,
                                     double range_share) {
  std::vector<kc::Bits> masks;
  while (masks.size() < wide.size()) {
    const bool w = wide[masks.size()];
    const kc::Bits m = bits_and(
        random_acl_mask(env.rng, w, env.rng.range(low_bytes, high_bytes), env.rng.chance(range_share)),
        key_width_mask(w));
    bool clash = m == kc::Bits{};
    for (size_t g = 0; g < masks.size(); ++g) clash = clash || (masks[g] == m && wide[g] == w);
    if (!clash) masks.push_back(m);
  }
  return masks;
}

void send_group_list(Env& env, const std::vector<kc::AclGroupCfg>& groups) {
  std::vector<CommandPtr> sent;
  for (const auto& g : groups) sent.push_back(env.send(kc::cmd_acl_group(g, env.next_cookie())));
  env.wait_commands();
  for (const auto& c : sent) expect(env.receipt_of(c).got.code == rc::kOk, "ACL_GROUP on an empty table was refused");
}

int profile_of(bool wide) { return wide ? kAclWide : kAclNarrow; }

using PvBytes = std::array<uint8_t, 64>;

// lookups aimed at rule probes: the due queue first, then known probes and random vectors
struct ProbeTraffic {
  std::deque<AclProbe> due;
  std::vector<AclProbe> probes;
  double random_share = 0.15;
};

PvDriver::Source probe_source(std::shared_ptr<ProbeTraffic> t) {
  return [t](Rng& rng, Lookup& out) {
    if (!t->due.empty()) {
      out.pv = t->due.front().pv;
      out.profile = static_cast<uint8_t>(profile_of(t->due.front().wide));
      t->due.pop_front();
      return true;
    }
    if (t->probes.empty() || rng.chance(t->random_share)) {
      out.pv = random_pv(rng);
      out.profile = static_cast<uint8_t>(rng.chance(0.5) ? kAclWide : kAclNarrow);
      return true;
    }
    const AclProbe& p = t->probes[rng.range(0, t->probes.size() - 1)];
    out.pv = p.pv;
    out.profile = static_cast<uint8_t>(profile_of(p.wide));
    return true;
  };
}

struct FillRule {
  kc::AclRule rule;
  AclProbe probe;
  int group = 0;
};

struct FillResult {
  size_t inserted = 0;
  size_t first_failure = 0;
  size_t own_answers = 0;
  size_t overflow_at_target = 0;
};

// fills one layout to 4,096 rules in transactions under lookups, then goes on in the layout's proportions
// until the first refusal when extend is set
FillResult fill_layout(Env& env, const std::string& name, const std::vector<int>& planned, const std::vector<bool>& wide,
                       bool extend) {
  env.start();
  ResultCounts counts;
  table_setup(env, counts);
  env.cmd.set_timing(0.05, 2, 0.02, 1);
  env.sink.set_ready(0.95);

  const std::vector<int> banks = banks_for_plan(planned);
  const auto masks = distinct_masks(env, wide, 4, 8, 0.3);
  const auto groups = plan_groups(env, banks, wide, masks);
  send_group_list(env, groups);
  std::printf("%s: %zu groups, banks %s\n", name.c_str(), groups.size(), describe_banks(banks).c_str());
  std::fflush(stdout);

  auto traffic = std::make_shared<ProbeTraffic>();
  std::map<PvBytes, uint16_t> owner;
  uint64_t sweep_hits = 0;
  bool sweeping = false;
  std::map<uint16_t, bool> answered;
  env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
    if (r.acl_overflow) ++counts.acl_overflow;
    if (!sweeping || !r.acl_hit) return;
    auto it = owner.find(f.lookup.pv.bytes);
    if (it != owner.end() && it->second == r.acl_rule_id) answered[r.acl_rule_id] = true;
    ++sweep_hits;
  };
  // the model scans every rule for each lookup, so the fill runs at a lighter load and the sweeps at full load
  env.lookups(probe_source(traffic), 0.3);

  // rules in the planned proportions, shuffled
  std::vector<int> order;
  for (size_t g = 0; g < planned.size(); ++g) order.insert(order.end(), planned[g], static_cast<int>(g));
  for (size_t i = order.size(); i > 1; --i) std::swap(order[i - 1], order[env.rng.range(0, i - 1)]);
  const int total_planned = std::accumulate(planned.begin(), planned.end(), 0);
  const uint16_t first_id = static_cast<uint16_t>(env.rng.range(1, 20000));
  auto make_rule = [&](int g, size_t index) {
    FillRule f;
    f.group = g;
    f.probe = AclProbe{random_pv(env.rng), groups[g].wide};
    f.rule = rule_for(probe_key(env, f.probe.pv, groups[g].wide), groups[g].mask, groups[g].wide,
                      static_cast<uint16_t>(env.rng.u32()), static_cast<uint16_t>(first_id + index),
                      random_action(env.rng));
    return f;
  };

  std::vector<FillRule> rules;
  std::vector<CommandPtr> inserts;
  std::vector<uint8_t> codes;
  FillResult result;
  const size_t limit = extend ? 2 * kc::kAclRules : kc::kAclRules;
  constexpr size_t kBatch = 128;
  try {
    while (rules.size() < limit) {
      const size_t start = rules.size();
      env.send(kc::cmd_begin(false, env.next_cookie()));
      while (rules.size() < limit && rules.size() - start < kBatch) {
        int g = 0;
        if (rules.size() < order.size()) {
          g = order[rules.size()];
        } else {
          int pick = env.rng.range(0, total_planned - 1);
          while (pick >= planned[g]) pick -= planned[g++];
        }
        rules.push_back(make_rule(g, rules.size()));
        inserts.push_back(acl_insert(env, rules.back().rule));
        throttle(env, 24);
      }
      env.send(kc::cmd_commit(env.next_cookie()));
      env.wait_commands();

      // every rule of the batch is looked up at least once at the new epoch
      for (size_t i = start; i < rules.size(); ++i) codes.push_back(env.receipt_of(inserts[i]).got.code);
      for (size_t i = start; i < rules.size(); ++i) {
        if (codes[i] != rc::kOk) continue;
        traffic->due.push_back(rules[i].probe);
        traffic->probes.push_back(rules[i].probe);
        owner[rules[i].probe.pv.bytes] = rules[i].rule.rule_id;
      }
      if (traffic->probes.size() > 6000) traffic->probes.erase(traffic->probes.begin(), traffic->probes.begin() + 1000);

      for (size_t i = start; i < rules.size(); ++i) {
        if (codes[i] == rc::kOk) {
          ++result.inserted;
          continue;
        }
        if (result.first_failure == 0) result.first_failure = i + 1;
      }
      if (rules.size() == kc::kAclRules) result.overflow_at_target = env.model.acl_overflow_count();
      if (result.first_failure != 0) break;
    }
  } catch (const TestFail& e) {
    std::printf("%s: %zu rules placed when the check failed\n", name.c_str(), result.inserted);
    std::fflush(stdout);
    throw;
  }
  env.pv.set_load(1.0);
  env.wait_until([&] { return traffic->due.empty(); }, 20000, "the probe queue");

  // every placed rule once more, with its own answer counted
  env.run(40);
  sweeping = true;
  size_t placed_rules = 0;
  for (size_t i = 0; i < codes.size(); ++i) {
    if (codes[i] != rc::kOk) continue;
    traffic->due.push_back(rules[i].probe);
    ++placed_rules;
  }
  env.wait_until([&] { return traffic->due.empty(); }, 20000, "the final sweep");
  env.run(40);
  sweeping = false;
  result.own_answers = answered.size();

  const std::string refusal =
      result.first_failure ? format("first refusal at rule %zu", result.first_failure) : std::string("no refusal");
  std::printf("%s: %zu rules placed, %s, %zu overflow entries in use at %d rules, %zu of %zu rules answered their "
              "own probe\n",
              name.c_str(), result.inserted, refusal.c_str(), result.overflow_at_target, kc::kAclRules,
              result.own_answers, placed_rules);
  expect(result.first_failure == 0 || result.first_failure > static_cast<size_t>(kc::kAclRules),
         format("%s: rule %zu was refused, the layout must hold %d rules", name.c_str(), result.first_failure,
                kc::kAclRules));
  expect(result.own_answers * 100 >= placed_rules * 95,
         format("%s: only %zu of %zu probes were answered by their own rule", name.c_str(), result.own_answers,
                placed_rules));
  expect(counts.acl_overflow > 0 || result.overflow_at_target == 0, "no lookup was answered from the overflow array");
  env.sb.on_result = nullptr;
  return result;
}

void acl_fill(Env& env) {
  // bank split of the unequal layout
  std::vector<int> unequal(15, 200);
  unequal.push_back(1096);
  expect(describe_banks(banks_for_plan(unequal)) == "1 x 6, 11 x 2, 4 x 1",
         "the bank rule gives " + describe_banks(banks_for_plan(unequal)) + " for 15 groups of 200 and one of 1,096");
  fill_layout(env, "15 x 200 + 1 x 1096", unequal, std::vector<bool>(16, false), true);
}

// halving sizes, 2,048 down to 2, 1 and 1, with both widths
void acl_fill_halving(Env& env) {
  std::vector<int> halving;
  for (int size = 2048; size >= 1; size /= 2) halving.push_back(size);
  halving.push_back(1);
  expect(describe_banks(banks_for_plan(halving)) == "1 x 12, 1 x 6, 1 x 3, 1 x 2, 9 x 1",
         "the bank rule gives " + describe_banks(banks_for_plan(halving)) + " for the halving layout");
  std::vector<bool> wide;
  for (size_t g = 0; g < halving.size(); ++g) wide.push_back(env.rng.chance(0.4));
  fill_layout(env, "2048, 1024, ..., 1, 1", halving, wide, false);
}

// scenarios of acl_layouts, one set per group count
struct LayoutStats {
  uint64_t overflow_wins = 0, bank_wins = 0, ties = 0, cross_group = 0, decoys = 0, range_rules = 0, spills = 0,
           moves = 0;
};

// a probe with some range-checker fields on a boundary of their checker
kc::Pv boundary_pv(Env& env) {
  kc::Pv pv = random_pv(env.rng);
  for (int n = 0; n < 16; ++n) {
    if (!env.rng.chance(0.3)) continue;
    const kc::RangeCfg& c = env.sb.range(n);
    uint16_t field = 0;
    switch (env.rng.range(0, 3)) {
      case 0: field = c.low; break;
      case 1: field = c.high; break;
      case 2: field = static_cast<uint16_t>(c.low - 1); break;
      default: field = static_cast<uint16_t>(c.high + 1); break;
    }
    pv.bytes[c.pv_byte & 63] = static_cast<uint8_t>(field >> 8);
    pv.bytes[(c.pv_byte + 1) & 63] = static_cast<uint8_t>(field);
  }
  return pv;
}

// the same probe with one range field moved across its boundary
kc::Pv across_boundary(Env& env, const kc::Pv& pv) {
  kc::Pv other = pv;
  const int n = env.rng.range(0, 14);
  const kc::RangeCfg& c = env.sb.range(n);
  const uint16_t field = static_cast<uint16_t>(pv.bytes[c.pv_byte & 63] << 8 | pv.bytes[(c.pv_byte + 1) & 63]);
  uint16_t moved = static_cast<uint16_t>(c.low - 1);
  if (field < c.low || field > c.high) moved = env.rng.chance(0.5) ? c.low : c.high;
  other.bytes[c.pv_byte & 63] = static_cast<uint8_t>(moved >> 8);
  other.bytes[(c.pv_byte + 1) & 63] = static_cast<uint8_t>(moved);
  return other;
}

kc::Bits range_only_mask() {
  kc::Bits m{};
  m[0] = 0xffff;
  return m;
}

void acl_layouts(Env& env) {
  LayoutStats total;
  for (int count : {1, 2, 4, 8, 16}) {
    env.start();
    ResultCounts counts;
    auto t = table_setup(env, counts);
    t->route_share = 0.0;
    t->probe_share = 1.0;
    t->random_share = 0.05;

    // unequal plans, both widths, some masks with range bits and one of range bits alone
    std::vector<int> planned;
    std::vector<bool> wide;
    for (int g = 0; g < count; ++g) {
      planned.push_back(env.rng.range(1, 40) * (g == 0 ? 4 : 1));
      wide.push_back(count == 1 ? env.rng.chance(0.5) : (g % 2 == 1));
    }
    std::vector<kc::Bits> masks = distinct_masks(env, wide, 2, 8, 0.5);
    if (count >= 4) {
      wide[2] = false;
      masks[2] = range_only_mask();
    }
    const std::vector<int> banks = banks_for_plan(planned);
    const auto groups = plan_groups(env, banks, wide, masks);
    send_group_list(env, groups);

    LayoutStats stats;
    // ids below 1,000 are kept for the rules that must win a tie
    uint16_t next_id = static_cast<uint16_t>(env.rng.range(1000, 30000));
    uint16_t low_id = static_cast<uint16_t>(env.rng.range(1, 20));
    auto new_id = [&] { return next_id += static_cast<uint16_t>(env.rng.range(1, 3)); };
    auto new_low_id = [&] { return ++low_id; };

    std::vector<kc::AclRule> shuffled;
    std::vector<std::vector<kc::AclRule>> ordered;
    const int probes_per_group = std::max(4, 48 / count);
    for (int g = 0; g < count; ++g) {
      const auto& cfg = groups[g];
      for (int n = 0; n < probes_per_group; ++n) {
        const bool boundary = cfg.mask[0] & 0xffff ? env.rng.chance(0.7) : env.rng.chance(0.2);
        AclProbe probe{boundary ? boundary_pv(env) : random_pv(env.rng), cfg.wide};
        t->probes.push_back(probe);
        t->probes.push_back({across_boundary(env, probe.pv), cfg.wide});
        const kc::Bits key = probe_key(env, probe.pv, cfg.wide);
        const uint16_t priority = static_cast<uint16_t>(env.rng.range(1, 6) * 1000);
        if (cfg.mask[0] & 0xffff) ++stats.range_rules;

        // equal priorities in the group's row, ids not in insert order
        const int same = env.rng.range(1, 3);
        for (int k = 0; k < same; ++k)
          shuffled.push_back(rule_for(key, cfg.mask, cfg.wide, priority, new_id(), random_action(env.rng)));
        if (same > 1) ++stats.ties;

        // an overflow rule at the same priority, with a lower or a higher id than the bank rules
        if (env.rng.chance(0.5)) {
          const kc::Bits mask = random_acl_mask(env.rng, cfg.wide, env.rng.range(1, 5), env.rng.chance(0.5));
          kc::AclRule r = rule_for(key, mask, cfg.wide, priority, 0, random_action(env.rng));
          r.rule_id = env.rng.chance(0.5) ? new_low_id() : new_id();
          if (!(r.mask == cfg.mask)) shuffled.push_back(r), ++stats.overflow_wins;
        }

        // a rule of another group of the same width on the same probe, equal priority, the lower id in the
        // higher group
        for (int other = g + 1; other < count; ++other) {
          if (groups[other].wide != cfg.wide || !env.rng.chance(0.5)) continue;
          kc::AclRule r = rule_for(key, groups[other].mask, cfg.wide, priority, 0, random_action(env.rng));
          r.rule_id = new_low_id();
          shuffled.push_back(r);
          ++stats.cross_group;
          break;
        }

        // a rule of the other width with the narrow key's bits and a higher priority, which must never match
        if (!cfg.wide && env.rng.chance(0.3)) {
          kc::Bits mask = random_acl_mask(env.rng, false, env.rng.range(2, 6), true);
          shuffled.push_back(rule_for(key, mask, true, static_cast<uint16_t>(priority + 500), new_id(),
                                      random_action(env.rng)));
          ++stats.decoys;
        }

        // groups of one or two banks: the same match until the rows are full, the rest in the overflow array,
        // inserted in order so that the last ones spill, with the lowest id among them now and then
        if (n < 2 && banks[g] <= 2) {
          std::vector<kc::AclRule> run;
          const int fill = banks[g] * 4 + 2;
          const bool descending = n == 0;
          for (int k = 0; k < fill; ++k) run.push_back(rule_for(key, cfg.mask, cfg.wide, priority, 0, random_action(env.rng)));
          for (int k = 0; k < fill; ++k) run[k].rule_id = descending ? static_cast<uint16_t>(next_id + fill - k) : 0;
          if (descending) next_id = static_cast<uint16_t>(next_id + fill + 1);
          for (int k = 0; k < fill; ++k)
            if (!descending) run[k].rule_id = new_id();
          ordered.push_back(run);
          ++stats.spills;
        }
      }
    }
    for (size_t i = shuffled.size(); i > 1; --i) std::swap(shuffled[i - 1], shuffled[env.rng.range(0, i - 1)]);

    // inserts under full lookup load, the ordered runs between the shuffled rules
    size_t next_run = 0;
    for (size_t i = 0; i < shuffled.size(); ++i) {
      acl_insert(env, shuffled[i]);
      if (next_run < ordered.size() && env.rng.chance(0.1)) {
        for (const auto& r : ordered[next_run]) acl_insert(env, r);
        ++next_run;
      }
      throttle(env, 16);
    }
    for (; next_run < ordered.size(); ++next_run)
      for (const auto& r : ordered[next_run]) {
        acl_insert(env, r);
        throttle(env, 16);
      }
    env.wait_commands();
    env.run(600);

    // a rule of a full row moves to the overflow array with a new priority, and back to a bank once a slot of
    // its row is free again, one epoch each
    for (auto& run : ordered) {
      if (run.size() < 3 || stats.moves >= 8) continue;
      kc::AclRule mover = run[0];
      mover.priority = static_cast<uint16_t>(mover.priority + 1);
      acl_insert(env, mover);
      env.wait_commands();
      env.run(150);
      acl_delete(env, run[1]);
      env.wait_commands();
      env.run(100);
      mover.priority = static_cast<uint16_t>(mover.priority + 1);
      acl_insert(env, mover);
      env.wait_commands();
      env.run(150);
      run[0] = mover;
      run.erase(run.begin() + 1);
      ++stats.moves;

      // the same in one transaction: the old copy leaves and a new copy is placed at one commit
      env.send(kc::cmd_begin(false, env.next_cookie()));
      acl_delete(env, mover);
      mover.priority = static_cast<uint16_t>(mover.priority - 3);
      acl_insert(env, mover);
      env.send(kc::cmd_commit(env.next_cookie()));
      env.wait_commands();
      env.run(100);
      run[0] = mover;
    }

    // deletes of a third and inserts again, at full load
    std::vector<kc::AclRule> all = shuffled;
    for (const auto& run : ordered) all.insert(all.end(), run.begin(), run.end());
    for (size_t i = 0; i < all.size(); i += 3) {
      acl_delete(env, all[i]);
      if (env.rng.chance(0.3)) {
        kc::AclRule r = all[env.rng.range(0, all.size() - 1)];
        r.priority = static_cast<uint16_t>(env.rng.range(1, 6) * 1000);
        acl_insert(env, r);
      }
      throttle(env, 16);
    }
    env.wait_commands();
    env.run(600);
    expect_quiet_tables(env);

    std::printf("%d groups (banks %s): %llu hits, %llu misses, %llu overflow answers, %zu overflow rules in use\n",
                count, describe_banks(banks).c_str(), (unsigned long long)counts.acl_hit,
                (unsigned long long)counts.acl_miss, (unsigned long long)counts.acl_overflow,
                env.model.acl_overflow_count());
    expect(counts.acl_hit > 800 && counts.acl_miss > 50,
           format("%d groups: %llu acl hits and %llu misses", count, (unsigned long long)counts.acl_hit,
                  (unsigned long long)counts.acl_miss));
    expect(counts.acl_overflow > 20, format("%d groups: only %llu answers from the overflow array", count,
                                            (unsigned long long)counts.acl_overflow));
    total.ties += stats.ties;
    total.overflow_wins += stats.overflow_wins;
    total.cross_group += stats.cross_group;
    total.decoys += stats.decoys;
    total.range_rules += stats.range_rules;
    total.spills += stats.spills;
    total.moves += stats.moves;
    env.sb.on_result = nullptr;
  }
  std::printf("ties %llu, overflow ties %llu, cross-group ties %llu, width decoys %llu, range rules %llu, full rows "
              "%llu, moves %llu\n",
              (unsigned long long)total.ties, (unsigned long long)total.overflow_wins,
              (unsigned long long)total.cross_group, (unsigned long long)total.decoys,
              (unsigned long long)total.range_rules, (unsigned long long)total.spills, (unsigned long long)total.moves);
  expect(total.ties > 30 && total.overflow_wins > 30 && total.cross_group > 10 && total.decoys > 10 &&
             total.range_rules > 10 && total.spills >= 8 && total.moves >= 8,
         "too few of the built cases for the test to mean anything");
}

const TestRegistrar registrar{
    {"acl_fill", acl_fill, 1500000},
    {"acl_fill_halving", acl_fill_halving, 1000000},
    {"acl_layouts", acl_layouts, 1000000},
};

}  // namespace
}  // namespace tb
