#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_keys.h"
#include "tb_tests.h"

namespace tb {
namespace {

bool same_bucket(const kc::Bucket& a, const kc::Bucket& b) { return a.bank == b.bank && a.row == b.row; }

bool has_bucket(const std::vector<kc::Bucket>& list, const kc::Bucket& b) {
  return std::any_of(list.begin(), list.end(), [&](const kc::Bucket& x) { return same_bucket(x, b); });
}

std::vector<kc::Bucket> candidates_of(Env& env, const kc::EmKey& key) {
  const auto c = kc::em_candidates(key, env.model.seed_a(), env.model.seed_b());
  return {c.begin(), c.end()};
}

// a random key with the bucket among its candidates and no other candidate among the avoided buckets
kc::EmKey key_through(Env& env, bool wide, const kc::Bucket& bucket, const std::vector<kc::Bucket>& avoid) {
  for (int tries = 0; tries < 400000; ++tries) {
    const kc::EmKey key = random_key(env.rng, wide);
    bool has = false, clash = false;
    for (const auto& c : candidates_of(env, key)) {
      if (same_bucket(c, bucket))
        has = true;
      else
        clash = clash || has_bucket(avoid, c);
    }
    if (has && !clash) return key;
  }
  throw TestFail("no key found through the bucket");
}

uint8_t code_of(Env& env, const CommandPtr& command) {
  env.wait_commands();
  return env.receipt_of(command).want.code;
}

// inserts with bound 0 whatever the model places in a bucket row, until the wanted count is placed
size_t fill_rows(Env& env, const std::vector<kc::EmKey>& keys, size_t wanted) {
  size_t placed = 0;
  for (const auto& key : keys) {
    if (placed == wanted) break;
    if (env.model.locate(key).found) continue;
    const kc::Trace t = env.model.trial(kc::cmd_em_insert(key, 1, false, 0));
    if (t.chain || t.writes.empty()) continue;
    env.insert(key, env.rng.u32());
    ++placed;
  }
  env.wait_commands();
  return placed;
}

void lookups_of(Env& env, const std::vector<kc::EmKey>& pool) {
  const kc::Profile narrow = env.sb.profile(kNarrow), wide = env.sb.profile(kWide);
  env.lookups(
      [&env, pool, narrow, wide](Rng& rng, Lookup& out) {
        const auto& moved = env.model.last_trace().moved;
        const bool hot = !moved.empty() && rng.chance(0.7);
        const kc::EmKey& key = hot ? moved[rng.range(0, moved.size() - 1)] : pool[rng.range(0, pool.size() - 1)];
        out = lookup_for(key.wide ? kWide : kNarrow, key.wide ? wide : narrow, key, rng);
        return true;
      },
      1.0);
}

// A chain of exactly 64 moves that is placed. Four families of keys whose buckets chain into each other fill 13
// buckets, so a new key of one of them walks through full buckets only. The entry that the 64th displacement
// meets for the first time is then swapped for a key whose other three buckets lie outside and have one free
// slot, so the walk is unchanged up to that displacement and ends there.
void chain_bound_max(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));

  std::vector<std::vector<kc::EmKey>> families;
  std::vector<kc::Bucket> region;
  families.push_back(same_crc_keys(random_key(env.rng, false), 24, env.rng));
  for (const auto& b : candidates_of(env, families[0][0])) region.push_back(b);
  for (int f = 1; f < 4; ++f) {
    const kc::Bucket link = candidates_of(env, families[f - 1][0])[env.rng.range(1, 3)];
    families.push_back(same_crc_keys(key_through(env, false, link, region), 24, env.rng));
    for (const auto& b : candidates_of(env, families[f][0]))
      if (!has_bucket(region, b)) region.push_back(b);
  }
  expect(region.size() == 13, format("the families span %zu buckets, not 13", region.size()));
  std::vector<kc::EmKey> pool;
  for (const auto& f : families) pool.insert(pool.end(), f.begin(), f.end());
  lookups_of(env, pool);

  // every slot of the region, with no chain and nothing in the stash
  set_cuckoo_bound(env, 0);
  std::vector<kc::EmKey> order;
  for (size_t i = 0; i < 24; ++i)
    for (const auto& f : families) order.push_back(f[i]);
  const size_t slots = region.size() * 4;
  expect(fill_rows(env, order, slots) == slots, "the region was not filled");
  expect(env.model.chain_stats().chains == 0, "a chain ran while the region filled");

  // a new key and an lfsr state whose walk meets a fresh entry at displacement 64
  set_cuckoo_bound(env, kc::kCuckooBoundMax);
  std::vector<kc::EmKey> fresh;
  for (const auto& f : families)
    for (const auto& key : f)
      if (!env.model.locate(key).found) {
        fresh.push_back(key);
        break;
      }
  expect(fresh.size() == families.size(), "a family has no key left outside the table");
  int chosen = -1;
  kc::EmKey last;
  for (int burn = 0; burn < 200 && chosen < 0; ++burn) {
    for (size_t i = 0; i < fresh.size() && chosen < 0; ++i) {
      const auto beats = kc::cmd_em_insert(fresh[i], 1, false, 0);
      const kc::Trace full = env.model.trial(beats, kc::kCuckooBoundMax);
      const kc::Trace short_one = env.model.trial(beats, kc::kCuckooBoundMax - 1);
      expect(full.chain && full.rolled_back && full.displacements == kc::kCuckooBoundMax,
             format("a walk in the full region ended after %d displacements", full.displacements));
      if (full.moved.size() == short_one.moved.size() + 1) {
        chosen = static_cast<int>(i);
        last = full.moved.back();
      }
    }
    if (chosen >= 0) break;

    // one displacement shifts the lfsr once; the rolled-back key leaves the stash again
    set_cuckoo_bound(env, 1);
    expect(code_of(env, env.insert(fresh[0], 1)) == rc::kOk && env.model.locate(fresh[0]).stash,
           "the key of a one-move chain is not in the stash");
    expect(code_of(env, env.remove(fresh[0])) == rc::kOk, "the stashed key was not deleted");
    set_cuckoo_bound(env, kc::kCuckooBoundMax);
  }
  expect(chosen >= 0, "no lfsr state gave a walk that meets a fresh entry at displacement 64");
  const kc::Location spot = env.model.locate(last);
  expect(spot.found && !spot.stash, "the entry of displacement 64 is not in a bucket");

  // the exit key in that slot, with its other buckets full of its own family but for one slot
  const kc::Bucket held{spot.bank, spot.row};
  std::vector<kc::Bucket> avoid = region;
  const auto exits = same_crc_keys(key_through(env, false, held, avoid), 13, env.rng);
  std::vector<kc::EmKey> outside(exits.begin() + 1, exits.end());
  set_cuckoo_bound(env, 0);
  expect(fill_rows(env, outside, outside.size()) == outside.size(), "the outside buckets were not filled");
  expect(code_of(env, env.remove(last)) == rc::kOk, "the entry of displacement 64 was not deleted");
  expect(code_of(env, env.insert(exits[0], env.rng.u32())) == rc::kOk, "the exit key was not inserted");
  const kc::Location exit_spot = env.model.locate(exits[0]);
  expect(exit_spot.found && !exit_spot.stash && exit_spot.bank == spot.bank && exit_spot.row == spot.row &&
             exit_spot.slot == spot.slot,
         "the exit key did not take the freed slot");
  expect(code_of(env, env.remove(outside[0])) == rc::kOk, "an outside key was not deleted");
  pool.insert(pool.end(), exits.begin(), exits.end());
  lookups_of(env, pool);

  set_cuckoo_bound(env, kc::kCuckooBoundMax);
  const auto beats = kc::cmd_em_insert(fresh[chosen], 1, false, 0);
  const kc::Trace plan = env.model.trial(beats);
  expect(plan.chain && !plan.rolled_back && plan.displacements == kc::kCuckooBoundMax,
         format("the planned chain makes %d displacements%s", plan.displacements,
                plan.rolled_back ? " and rolls back" : ""));
  expect(code_of(env, env.insert(fresh[chosen], env.rng.u32())) == rc::kOk, "the 64-move insert failed");
  const kc::Trace& t = env.model.last_trace();
  expect(t.chain && !t.rolled_back && t.displacements == kc::kCuckooBoundMax,
         format("the insert made %d displacements", t.displacements));
  expect(env.model.locate(exits[0]).found && !env.model.locate(exits[0]).stash, "the exit key left the table");
  env.run(200);
  env.drain_lookups();
  std::printf("chain of %d moves placed after %llu chains in all\n", t.displacements,
              (unsigned long long)env.model.chain_stats().chains);
}

// A 72-bit key whose buckets also hold one 144-bit entry of the same CRC. When the walk displaces the 144-bit
// entry, the entry finds only full pairs of 72-bit entries, which it cannot take, so the chain stops short of
// the bound.
void chain_no_victim(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  const auto family = same_crc_keys(random_key(env.rng, false), 24, env.rng);
  const kc::EmKey wide = forge_crc(random_key(env.rng, true), key_crc(family[0]));
  expect(same_buckets(wide, family[0], env.model.seed_a(), env.model.seed_b()), "the forged key has other buckets");
  std::vector<kc::EmKey> pool(family.begin(), family.end());
  pool.push_back(wide);
  lookups_of(env, pool);

  set_cuckoo_bound(env, 0);
  expect(code_of(env, env.insert(wide, env.rng.u32())) == rc::kOk, "the 144-bit key was not inserted");
  expect(fill_rows(env, family, 14) == 14, "the buckets were not filled");
  expect(!env.model.locate(wide).stash, "the 144-bit key is in the stash");

  set_cuckoo_bound(env, kc::kCuckooBoundMax);
  int stops = 0;
  for (size_t i = 14; i < family.size() && stops < 3; ++i) {
    const kc::Trace plan = env.model.trial(kc::cmd_em_insert(family[i], 1, false, 0));
    const bool wanted = plan.chain && plan.rolled_back && plan.displacements > 0 &&
                        plan.displacements < kc::kCuckooBoundMax &&
                        std::any_of(plan.moved.begin(), plan.moved.end(),
                                    [&](const kc::EmKey& k) { return k.wide; });
    expect(code_of(env, env.insert(family[i], env.rng.u32())) == rc::kOk, "a stashed insert failed");
    stops += wanted;
    env.run(env.rng.range(0, 40));
  }
  expect(stops > 0, "no walk reached the 144-bit entry before the bound");
  expect(!env.model.locate(wide).stash && env.model.locate(wide).found, "the 144-bit entry moved");
  env.run(200);
  env.drain_lookups();
}

const TestRegistrar registrar{
    {"chain_bound_max", chain_bound_max, 400000},
    {"chain_no_victim", chain_no_victim, 200000},
};

}  // namespace
}  // namespace tb
