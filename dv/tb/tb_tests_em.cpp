#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_keys.h"
#include "tb_tests.h"

namespace tb {
namespace {

bool same_bucket(const kc::Bucket& a, const kc::Bucket& b) { return a.bank == b.bank && a.row == b.row; }

bool any_shared(const std::vector<kc::Bucket>& a, const std::vector<kc::Bucket>& b) {
  for (const auto& x : a)
    for (const auto& y : b)
      if (same_bucket(x, y)) return true;
  return false;
}

std::vector<kc::Bucket> buckets_of(const kc::EmKey& key, uint32_t seed_a, uint32_t seed_b) {
  const auto c = kc::em_candidates(key, seed_a, seed_b);
  return {c.begin(), c.end()};
}

// a narrow key whose way A buckets under seed are those of the mix value with the low 13 bits given
kc::EmKey key_for_way_a(Env& env, uint32_t seed, uint32_t low_bits) {
  const uint32_t m = (env.rng.u32() << 13) | (low_bits & 0x1fff);
  return forge_crc(random_key(env.rng, false), unmix(m) ^ seed);
}

// a random key with the bucket among its candidates and none of the avoided buckets
kc::EmKey key_sharing(Env& env, bool wide, const kc::Bucket& bucket, const std::vector<kc::Bucket>& avoid) {
  for (int tries = 0; tries < 400000; ++tries) {
    const kc::EmKey key = random_key(env.rng, wide);
    bool has = false, clash = false;
    for (const auto& c : kc::em_candidates(key, env.model.seed_a(), env.model.seed_b())) {
      if (same_bucket(c, bucket)) {
        has = true;
        continue;
      }
      for (const auto& a : avoid) clash = clash || same_bucket(c, a);
    }
    if (has && !clash) return key;
  }
  throw TestFail("no key found that shares the bucket");
}

// lookups at one per cycle: the keys the last chain moved, the keys of interest and the pool
PvDriver::Source em_source(Env& env, std::shared_ptr<std::vector<kc::EmKey>> hot,
                           std::shared_ptr<std::vector<kc::EmKey>> pool) {
  return [&env, hot, pool](Rng& rng, Lookup& out) {
    const auto& moved = env.model.last_trace().moved;
    const kc::EmKey* key = nullptr;
    const int pick = rng.range(0, 99);
    if (pick < 30 && !moved.empty() && !env.model.loose())
      key = &moved[rng.range(0, moved.size() - 1)];
    else if (pick < 75 && !hot->empty())
      key = &(*hot)[rng.range(0, hot->size() - 1)];
    else if (!pool->empty())
      key = &(*pool)[rng.range(0, pool->size() - 1)];
    if (!key || rng.chance(0.05)) {
      out.pv = random_pv(rng);
      out.profile = static_cast<uint8_t>(rng.chance(0.5) ? kNarrow : kWide);
      return true;
    }
    out = lookup_for(key->wide ? kWide : kNarrow, env.sb.profile(key->wide ? kWide : kNarrow), *key, rng);
    return true;
  };
}

uint8_t code_after(Env& env, const CommandPtr& command) {
  env.wait_commands();
  return env.receipt_of(command).got.code;
}

// a delete or a modify sent right behind the insert whose chain moved the key
void chase_moves(Env& env, std::shared_ptr<std::vector<kc::EmKey>> hot) {
  const kc::EmKey hub = random_key(env.rng, false);
  const auto hub_buckets = buckets_of(hub, env.model.seed_a(), env.model.seed_b());
  std::vector<kc::EmKey> sides;
  for (int i = 0; i < 4; ++i) {
    std::vector<kc::Bucket> avoid;
    for (int j = 0; j < 4; ++j)
      if (j != i) avoid.push_back(hub_buckets[j]);
    const auto family = same_crc_keys(key_sharing(env, false, hub_buckets[i], avoid), 6, env.rng);
    sides.insert(sides.end(), family.begin(), family.end());
  }
  const auto hubs = same_crc_keys(hub, 40, env.rng);
  hot->assign(sides.begin(), sides.end());
  hot->insert(hot->end(), hubs.begin(), hubs.end());

  for (const auto& key : sides) env.insert(key, env.rng.u32());
  env.wait_commands();

  int deletes = 0, modifies = 0;
  for (const auto& key : hubs) {
    if (deletes >= 3 && modifies >= 3) break;
    env.wait_commands();
    const kc::Trace t = env.model.trial(kc::cmd_em_insert(key, 1, false, 0));
    // a key that fits, or whose chain rolls back, goes in as it is and moves the lfsr on
    if (!t.chain || t.rolled_back || t.moved.empty()) {
      env.insert(key, env.rng.u32());
      continue;
    }
    const kc::EmKey moved = t.moved[env.rng.range(0, t.moved.size() - 1)];
    env.insert(key, env.rng.u32());
    if (modifies <= deletes) {
      env.insert(moved, env.rng.u32(), env.rng.chance(0.5));
      ++modifies;
    } else {
      env.remove(moved);
      ++deletes;
    }
    env.wait_commands();
    env.run(env.rng.range(20, 80));
  }
  std::printf("chains followed by a modify of a moved key %d, by a delete %d\n", modifies, deletes);
  expect(deletes >= 2 && modifies >= 2, "too few chains moved a key for the follow-up commands");

  for (const auto& key : *hot)
    if (env.model.locate(key).found) env.remove(key);
  env.wait_commands();
  expect(env.model.em_count() == 0, "the chain keys were not all removed");
}

// eleven keys in distinct way A rows that all go to one bucket pair of way A under the new seed, so the
// rehash meets a full pair at the ninth of them in row order
void rehash_pause(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  env.sink.set_ready(0.8);
  auto hot = std::make_shared<std::vector<kc::EmKey>>();
  auto pool = std::make_shared<std::vector<kc::EmKey>>();
  env.lookups(em_source(env, hot, pool), 1.0);

  chase_moves(env, hot);

  const uint32_t seed_a = env.model.seed_a(), seed_b = env.model.seed_b();
  const uint32_t seed = env.rng.u32();
  const uint32_t target_bits = env.rng.u32() & 0x1fff;
  std::vector<kc::EmKey> keys;
  std::vector<kc::Bucket> taken;
  std::vector<kc::Bucket> target;
  while (keys.size() < 11) {
    const kc::EmKey key = key_for_way_a(env, seed, target_bits);
    const auto fresh = buckets_of(key, seed, seed_b);
    const std::vector<kc::Bucket> pair{fresh[0], fresh[1]};
    if (target.empty()) target = pair;
    expect(same_bucket(pair[0], target[0]) && same_bucket(pair[1], target[1]),
           "a forged key has other way A buckets under the new seed");
    const auto old = buckets_of(key, seed_a, seed_b);
    if (any_shared(old, taken) || any_shared(old, target)) continue;
    taken.insert(taken.end(), old.begin(), old.end());
    keys.push_back(key);
  }
  std::sort(keys.begin(), keys.end(), [&](const kc::EmKey& x, const kc::EmKey& y) {
    return kc::em_candidates(x, seed_a, seed_b)[0].row < kc::em_candidates(y, seed_a, seed_b)[0].row;
  });
  auto old_row = [&](size_t i) { return kc::em_candidates(keys[i], seed_a, seed_b)[0].row; };

  // other keys stay clear of every bucket the eleven use, before and after the seed change
  auto clear_key = [&](bool wide) {
    for (;;) {
      const kc::EmKey key = random_key(env.rng, wide);
      const auto old = buckets_of(key, seed_a, seed_b);
      const auto fresh = buckets_of(key, seed, seed_b);
      const std::vector<kc::Bucket> fresh_a{fresh[0], fresh[1]};
      if (any_shared(old, taken) || any_shared(old, target) || any_shared(fresh_a, taken) ||
          any_shared(fresh_a, target))
        continue;
      return key;
    }
  };
  for (int i = 0; i < 400; ++i) pool->push_back(clear_key(env.rng.chance(0.3)));
  hot->assign(keys.begin(), keys.end());

  for (const auto& key : keys) env.insert(key, env.rng.u32());
  for (size_t i = 0; i < 300; ++i) {
    env.insert((*pool)[i], env.rng.u32(), env.rng.chance(0.2));
    throttle(env, 16);
  }
  env.wait_commands();
  for (const auto& key : keys)
    expect(env.model.locate(key).bank == kc::em_candidates(key, seed_a, seed_b)[0].bank,
           "a key of the full pair is not in its first way A bank");
  env.run(200);

  // the rehash runs with modifies and new keys until it pauses; no delete, which would resume it
  const uint16_t cookie = env.next_cookie();
  const auto start = env.send(kc::cmd_rehash(0, seed, cookie));
  size_t next_new = 300;
  uint64_t during = 0;
  while (!env.sb.find_notice(cookie, rc::kTableFull)) {
    expect(env.cycle() < 400000, "no pause notice came");
    env.run(env.rng.range(50, 300));
    if (!env.rng.chance(0.3)) continue;
    if (env.rng.chance(0.5) && next_new < pool->size() - 40)
      env.insert((*pool)[next_new++], env.rng.u32());
    else
      env.insert((*pool)[env.rng.range(0, 299)], env.rng.u32());
    ++during;
    throttle(env, 2);
  }
  env.wait_commands();
  expect(env.receipt_of(start).got.code == rc::kOk, "REHASH was refused");
  expect(!env.sb.find_notice(cookie, rc::kOk), "the rehash ended with a full bucket pair in its way");

  auto expect_pause = [&](int row, size_t notices, const std::string& step) {
    std::vector<int> rows;
    for (const auto& n : env.sb.notices())
      if (n.receipt.cookie == cookie && n.receipt.code == rc::kTableFull) rows.push_back(n.receipt.info);
    expect(rows.size() == notices && rows.back() == row,
           format("%s: %zu pause notices, the last at row %d; expected %zu, the last at row %d", step.c_str(),
                  rows.size(), rows.empty() ? -1 : rows.back(), notices, row));
    const uint32_t status = env.read(reg::kRehashStatus);
    expect((status & reg::kRehashCursor) == static_cast<uint32_t>(row) && (status & reg::kRehashPaused) &&
               !(status & reg::kRehashWayB),
           format("%s: REHASH_STATUS 0x%08x, expected the cursor at row %d, paused, way A", step.c_str(), status, row));
    env.expect_reg(reg::kStatus, reg::kStatusRehash, reg::kStatusRehash);
    env.expect_reg(reg::kEmSeedA, seed_a);
  };
  expect_pause(old_row(8), 1, "first pause");
  std::printf("rehash paused at row %d after %llu commands; rows of the pair keys", old_row(8),
              (unsigned long long)during);
  for (size_t i = 0; i < keys.size(); ++i) std::printf(" %d", old_row(i));
  std::printf("\n");

  // a modify and an insert do not resume it; a committed delete of a key not yet moved does, and the row
  // pauses again
  env.insert(keys[9], env.rng.u32(), true);
  env.insert((*pool)[next_new++], env.rng.u32());
  env.wait_commands();
  env.run(600);
  expect_pause(old_row(8), 1, "after a modify in the pause");
  expect(code_after(env, env.remove(keys[10])) == rc::kOk, "delete of a key not yet moved");
  env.wait_until([&] { return env.sb.notices().size() >= 2; }, 20000, "the second pause notice");
  env.run(100);
  expect_pause(old_row(8), 2, "after a delete that frees no slot of the pair");

  // a delete of a moved key frees a slot of the pair: the row moves and the next key of the pair pauses it
  expect(code_after(env, env.remove(keys[0])) == rc::kOk, "delete of a moved key");
  env.wait_until([&] { return env.sb.notices().size() >= 3; }, 100000, "the third pause notice");
  env.run(100);
  expect_pause(old_row(9), 3, "after a delete of a moved key");
  env.insert(keys[1], env.rng.u32());
  expect(code_after(env, env.remove(keys[2])) == rc::kOk, "delete of a moved key");
  env.wait_until([&] { return env.sb.find_notice(cookie, rc::kOk) != nullptr; }, 200000, "the end notice");
  env.run(100);
  expect(env.sb.notices().size() == 4, format("%zu rehash notices, expected 4", env.sb.notices().size()));
  env.expect_reg(reg::kStatus, 0, reg::kStatusRehash);
  env.expect_reg(reg::kRehashStatus, 0, reg::kRehashCursor | reg::kRehashPaused);
  env.expect_reg(reg::kEmSeedA, seed);
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);

  // the moved keys under the new seed: deletes and modifies of them and of the rest
  for (int n = 0; n < 80; ++n) {
    const kc::EmKey& key = env.rng.chance(0.5) ? keys[env.rng.range(0, keys.size() - 1)]
                                               : (*pool)[env.rng.range(0, pool->size() - 1)];
    if (env.rng.chance(0.5))
      env.insert(key, env.rng.u32());
    else
      env.remove(key);
    throttle(env, 4);
  }
  env.wait_commands();
  env.run(200);
  expect(env.sb.stats().em_hits > 20000 && env.sb.stats().em_misses > 1000,
         format("%llu hits and %llu misses", (unsigned long long)env.sb.stats().em_hits,
                (unsigned long long)env.sb.stats().em_misses));
}

size_t stash_count(Env& env, const std::vector<kc::EmKey>& keys) {
  size_t n = 0;
  for (const auto& key : keys) n += env.model.locate(key).stash;
  return n;
}

void remove_all(Env& env, const std::vector<kc::EmKey>& keys) {
  for (const auto& key : keys)
    if (env.model.locate(key).found) {
      env.remove(key);
      throttle(env, 8);
    }
  env.wait_commands();
  env.expect_reg(reg::kEmCount, 0, 0x1ffff);
}

// random seeds, and keys that share all four buckets under one seed pair and none under another
void em_seeds(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  env.expect_reg(reg::kEmSeedA, reg::kSeedAReset);
  env.expect_reg(reg::kEmSeedB, reg::kSeedBReset);
  const uint32_t a1 = env.rng.u32(), b1 = env.rng.u32();
  write_seeds(env, a1, b1, true);

  // random traffic under the new seeds, with a same-crc family to fill buckets
  std::vector<kc::EmKey> pool;
  for (int i = 0; i < 48; ++i) pool.push_back(pool_key(env, i & 1));
  auto family = same_crc_keys(random_key(env.rng, false), 22, env.rng);
  pool.insert(pool.end(), family.begin(), family.end());
  traffic->keys = pool;
  env.lookups(traffic_source(env, traffic), 1.0);
  for (int n = 0; n < 300; ++n) {
    const bool crowded = env.rng.chance(0.5);
    const kc::EmKey& key = crowded ? family[env.rng.range(0, family.size() - 1)] : pool[env.rng.range(0, pool.size() - 1)];
    if (env.rng.chance(crowded ? 0.8 : 0.65))
      env.insert(key, env.rng.u32(), env.rng.chance(0.3));
    else
      env.remove(key);
    throttle(env, env.rng.range(1, 12));
  }
  env.wait_commands();
  const size_t random_stash = stash_count(env, pool);
  if (env.model.em_count() > 0) write_seeds(env, env.rng.u32(), env.rng.u32(), false);
  remove_all(env, pool);

  // twenty keys with the four buckets of the first under the seeds, by way A from the inverse mix and way B
  // by search; a second seed pair under which no two of them share a bucket
  const kc::EmKey base = random_key(env.rng, false);
  const uint32_t crc = key_crc(base);
  const uint32_t mix_a = kc::hash_mix(crc ^ a1), mix_b = kc::hash_mix(crc ^ b1);
  std::vector<kc::EmKey> crowd{base};
  std::set<uint32_t> crcs{crc};
  uint64_t tries = 0;
  while (crowd.size() < 20) {
    expect(++tries < 20000000, "no key with the four buckets was found");
    const uint32_t m = (env.rng.u32() << 13) | (mix_a & 0x1fff);
    const uint32_t c = unmix(m) ^ a1;
    if ((kc::hash_mix(c ^ b1) & 0x1fff) != (mix_b & 0x1fff) || !crcs.insert(c).second) continue;
    crowd.push_back(forge_crc(random_key(env.rng, false), c));
  }
  for (const auto& key : crowd)
    expect(same_buckets(key, base, a1, b1), "a crowd key has other buckets under the first seeds");
  uint32_t a2 = 0, b2 = 0;
  for (int attempt = 0;; ++attempt) {
    expect(attempt < 1000, "no seed pair separates the crowd");
    a2 = env.rng.u32();
    b2 = env.rng.u32();
    std::vector<kc::Bucket> seen;
    bool shared = false;
    for (const auto& key : crowd) {
      const auto b = buckets_of(key, a2, b2);
      shared = shared || any_shared(b, seen);
      seen.insert(seen.end(), b.begin(), b.end());
    }
    if (!shared) break;
  }
  traffic->keys = crowd;
  traffic->random_share = 0.05;

  // sixteen slots for twenty keys: four go to the stash after rolled-back chains
  for (const auto& key : crowd) {
    env.insert(key, env.rng.u32());
    throttle(env, 2);
  }
  env.wait_commands();
  env.run(2000);
  const size_t crowded = stash_count(env, crowd);
  expect(crowded == 4, format("%zu of 20 keys sharing four buckets are in the stash, expected 4", crowded));
  const uint64_t stash_hits = env.sb.stats().stash_hits;
  expect(stash_hits > 100, format("only %llu stash hits with the crowd in place", (unsigned long long)stash_hits));
  write_seeds(env, a2, b2, false);

  // the same keys under the second seeds have a bucket each
  remove_all(env, crowd);
  write_seeds(env, a2, b2, true);
  for (const auto& key : crowd) {
    env.insert(key, env.rng.u32());
    throttle(env, 2);
  }
  env.wait_commands();
  const uint64_t stash_before = env.sb.stats().stash_hits;
  env.run(2000);
  expect(stash_count(env, crowd) == 0, "keys apart under the second seeds are in the stash");
  expect(env.sb.stats().stash_hits == stash_before, "stash hits with every key in a bucket of its own");
  expect(env.sb.stats().em_hits > 3000, "too few lookups hit");
  std::printf("seeds 0x%08x 0x%08x then 0x%08x 0x%08x: %zu stash entries in the random phase, %zu with the crowd, "
              "%llu stash hits\n",
              a1, b1, a2, b2, random_stash, crowded, (unsigned long long)stash_hits);
}

const TestRegistrar registrar{
    {"rehash_pause", rehash_pause, 1000000},
    {"em_seeds", em_seeds, 600000},
};

}  // namespace
}  // namespace tb
