#include "tb_tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "tb_common.h"
#include "tb_keys.h"
#include "tb_tables.h"

namespace tb {
namespace {

void em_basic(Env& env) {
  env.start();
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
  auto traffic = default_traffic(env);

  std::vector<kc::EmKey> narrow, wide, absent;
  for (int i = 0; i < 24; ++i) narrow.push_back(pool_key(env, false));
  for (int i = 0; i < 24; ++i) wide.push_back(pool_key(env, true));
  for (int i = 0; i < 16; ++i) absent.push_back(random_key(env.rng, i & 1));
  traffic->keys = narrow;
  traffic->keys.insert(traffic->keys.end(), wide.begin(), wide.end());
  traffic->keys.insert(traffic->keys.end(), absent.begin(), absent.end());

  // a wide key equal to a narrow one padded with zeros must not match it
  kc::EmKey twin = narrow[0];
  twin.wide = true;
  traffic->keys.push_back(twin);
  env.lookups(traffic_source(env, traffic), 1.0);

  // inserts
  for (size_t i = 0; i < narrow.size(); ++i) {
    env.insert(narrow[i], env.rng.u32(), env.rng.chance(0.3));
    env.insert(wide[i], env.rng.u32(), env.rng.chance(0.3));
  }
  env.wait_commands();
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);
  write_seeds(env, env.rng.u32(), env.rng.u32(), false);

  // modifies
  for (int i = 0; i < 10; ++i) {
    env.insert(narrow[i], env.rng.u32(), env.rng.chance(0.5));
    env.insert(wide[i + 5], env.rng.u32(), env.rng.chance(0.5));
  }
  env.wait_commands();

  // deletes, present and absent
  for (int i = 10; i < 18; ++i) {
    env.remove(narrow[i]);
    env.remove(wide[i]);
  }
  for (int i = 0; i < 4; ++i) env.remove(absent[i]);
  env.remove(twin);
  env.wait_commands();
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);

  // reinsert some and place the twin next to its narrow key
  for (int i = 10; i < 14; ++i) env.insert(narrow[i], env.rng.u32());
  env.insert(twin, 0xabcdef);
  env.wait_commands();
  env.run(400);

  // interleaved modify and delete of one key, back to back
  for (int round = 0; round < 6; ++round) {
    env.insert(wide[0], env.rng.u32());
    env.remove(wide[0]);
    env.insert(wide[0], env.rng.u32(), true);
  }
  env.wait_commands();
  env.run(200);

  // emptied, the table takes new seeds again
  env.drain_lookups();
  for (const auto& key : traffic->keys) env.remove(key);
  env.wait_commands();
  expect(env.model.em_count() == 0, "the table did not empty");
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
  env.lookups(traffic_source(env, traffic), 1.0);
  for (int i = 0; i < 8; ++i) env.insert(narrow[i], env.rng.u32());
  for (int i = 0; i < 8; ++i) env.insert(wide[i], env.rng.u32());
  env.wait_commands();
  env.run(300);

  const auto& stats = env.sb.stats();
  expect(stats.em_hits > 500 && stats.em_misses > 200,
         format("too few hits (%llu) or misses (%llu) to mean anything", (unsigned long long)stats.em_hits,
                (unsigned long long)stats.em_misses));
  expect(count_code(env, rc::kNotFound) >= 5, "deletes of absent keys did not get NOT_FOUND");
}

void em_random(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  env.cmd.set_timing(0.5, 8, 0.3, 4);
  env.sink.set_ready(0.5);
  env.axi.set_timing(0.5, 4, 3);

  std::vector<kc::EmKey> pool;
  for (int i = 0; i < 48; ++i) pool.push_back(pool_key(env, i & 1));
  // a family sharing buckets so that some keys fill them and overflow
  auto family = same_crc_keys(random_key(env.rng, false), 24, env.rng);
  pool.insert(pool.end(), family.begin(), family.end());
  traffic->keys = pool;
  env.lookups(traffic_source(env, traffic), 1.0);

  // register reads and writes in the background, on both channels at once
  env.on_cycle = [&env] {
    if (!env.axi.busy()) {
      static const uint16_t reads[] = {reg::kEpoch, reg::kEpoch, reg::kStatus, reg::kEmCount, reg::kIrqStatus};
      env.read_async(env.rng.pick(reads, 5));
      if (env.rng.chance(0.5)) env.axi.write(reg::win_data(31), env.rng.u32());
    }
  };

  std::set<size_t> present;
  for (int n = 0; n < 600; ++n) {
    const size_t i = env.rng.range(0, pool.size() - 1);
    const int choice = env.rng.range(0, 99);
    if (choice < 60) {
      env.insert(pool[i], env.rng.u32(), env.rng.chance(0.3));
      present.insert(i);
    } else if (!present.empty() && choice < 90) {
      auto it = present.begin();
      std::advance(it, env.rng.range(0, present.size() - 1));
      env.remove(pool[*it]);
      present.erase(it);
    } else {
      env.remove(pool[i]);
      present.erase(i);
    }
    if (env.rng.chance(0.1)) env.run(env.rng.range(1, 100));
    throttle(env, env.rng.range(1, 16));
  }
  env.wait_commands();
  env.run(100);
  env.on_cycle = nullptr;
  expect(count_code(env, rc::kOk) > 300, "too few commands succeeded");
  expect(env.sb.stats().em_hits > 1000, "too few lookups hit");
}

// the commit edge while lookups of the old epoch are in the pipe
void commit_in_flight(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  const kc::EmKey narrow = random_key(env.rng, false);
  const kc::EmKey wide = random_key(env.rng, true);
  traffic->keys = {narrow, wide};
  traffic->narrow_profiles = {kNarrow};
  traffic->wide_profiles = {kWide};
  traffic->random_share = 0.05;
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);

  struct Seen {
    uint64_t accepted;
    uint16_t epoch;
  };
  std::vector<Seen> seen;
  env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
    if (f.lookup.profile == kNarrow || f.lookup.profile == kWide) seen.push_back({f.accepted, r.epoch});
  };
  env.lookups(traffic_source(env, traffic), 1.0);
  env.run(100);

  std::vector<CommandPtr> commands;
  for (int round = 0; round < 8; ++round) {
    const kc::EmKey& key = (round & 1) ? wide : narrow;
    commands.push_back(env.insert(key, env.rng.u32()));
    env.wait_commands();
    env.run(env.rng.range(0, 40));
    commands.push_back(env.insert(key, env.rng.u32(), true));
    env.wait_commands();
    env.run(env.rng.range(0, 40));
    commands.push_back(env.remove(key));
    env.wait_commands();
    env.run(env.rng.range(0, 40));
  }
  // the same changes back to back
  for (int round = 0; round < 4; ++round) {
    commands.push_back(env.insert(narrow, env.rng.u32()));
    commands.push_back(env.insert(wide, env.rng.u32()));
    commands.push_back(env.insert(narrow, env.rng.u32()));
    commands.push_back(env.remove(wide));
    commands.push_back(env.remove(narrow));
  }
  env.wait_commands();
  env.run(100);
  env.sb.on_result = nullptr;

  // every commit must have been crossed by lookups on both sides of it
  int crossed = 0;
  for (size_t i = 1; i < seen.size(); ++i)
    if (seen[i].epoch == seen[i - 1].epoch + 1 && seen[i].accepted <= seen[i - 1].accepted + 2) ++crossed;
  expect(crossed >= 30, format("only %d commits were crossed by back-to-back lookups", crossed));
  for (const auto& command : commands)
    expect(env.receipt_of(command).got.code == rc::kOk, "a command of the sequence did not succeed");
}

// a parse vector that builds key_a under profile a and key_b under profile b
kc::Pv dual_pv(const kc::Profile& a, const kc::EmKey& key_a, const kc::Profile& b, const kc::EmKey& key_b, Rng& rng) {
  kc::Pv pv = pv_for_key(a, key_a, rng);
  for (int i = 0; i < key_bytes(b.em_wide); ++i) pv.bytes[b.em_sel[i].pv_byte & 63] = key_b.bytes[i];
  return pv;
}

void profile_rewrite(Env& env) {
  env.start();
  auto traffic = default_traffic(env);

  // the two settings of the rewritten profile use disjoint bytes
  kc::Profile a = em_profile(false, 0);
  a.acl_range_mask = 0x00ff;
  a.lpm_enable = true;
  kc::Profile b = em_profile(true, 24);
  b.acl_range_mask = 0xff1f;
  b.acl_enable = true;
  const kc::EmKey key_a = random_key(env.rng, false);
  const kc::EmKey key_b = random_key(env.rng, true);
  const uint32_t result_a = 0x111111, result_b = 0x222222;
  env.write_profile(kRewritten, a);
  env.insert(key_a, result_a);
  env.insert(key_b, result_b);
  env.wait_commands();

  // range checkers on bytes the vectors vary around the bounds
  for (int n = 0; n < 16; ++n) {
    kc::RangeCfg r;
    r.enable = true;
    r.pv_byte = static_cast<uint8_t>(44 + (n & 7));
    r.low = 0x4000;
    r.high = 0xbfff;
    env.write_range(n, r);
  }

  uint64_t seen_a = 0, seen_b = 0;
  env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
    if (f.lookup.profile != kRewritten || !r.em_hit) return;
    if (r.em_result == result_a) ++seen_a;
    if (r.em_result == result_b) ++seen_b;
  };
  auto source = traffic_source(env, traffic);
  env.lookups(
      [&, source](Rng& rng, Lookup& out) {
        if (!rng.chance(0.8)) return source(rng, out);
        out.profile = kRewritten;
        out.pv = dual_pv(a, key_a, b, key_b, rng);
        for (int i = 44; i < 53; ++i)
          out.pv.bytes[i] = static_cast<uint8_t>(rng.chance(0.5) ? 0x40 : 0xbf) ^
                            static_cast<uint8_t>(rng.chance(0.5) ? 0 : rng.u8() & 1);
        return true;
      },
      1.0);
  env.run(100);

  // profile rewrites
  for (int round = 0; round < 10; ++round) {
    env.write_profile(kRewritten, (round & 1) ? a : b);
    env.run(env.rng.range(0, 60));
  }

  // range-checker rewrites
  for (int round = 0; round < 24; ++round) {
    kc::RangeCfg r = env.sb.range(round & 15);
    switch (env.rng.range(0, 3)) {
      case 0:
        r.enable = !r.enable;
        break;
      case 1:
        r.low = static_cast<uint16_t>(env.rng.chance(0.5) ? 0x4100 : 0x3f00);
        break;
      case 2:
        r.high = static_cast<uint16_t>(env.rng.chance(0.5) ? 0xbe00 : 0xc0ff);
        break;
      default:
        r.pv_byte = static_cast<uint8_t>(44 + env.rng.range(0, 8));
        break;
    }
    env.write_range(round & 15, r);
    env.run(env.rng.range(0, 30));
  }

  // operations 0 and 3 and a range index above 15 write nothing
  const kc::Profile current = env.sb.profile(kRewritten);
  const kc::Profile other = current.em_wide ? a : b;
  const auto words = other.window_words();
  for (int w = 0; w < 30; ++w) env.write(reg::win_data(w), words[w]);
  env.write(reg::kWinCtrl, reg::win_ctrl(0, kRewritten));
  env.run(30);
  env.write(reg::kWinCtrl, reg::win_ctrl(3, kRewritten));
  env.run(30);
  kc::RangeCfg off = env.sb.range(4);
  off.enable = !off.enable;
  off.low = 0;
  off.high = 0xffff;
  env.write(reg::win_data(0), static_cast<uint32_t>(off.low) | (static_cast<uint32_t>(off.high) << 16));
  env.write(reg::win_data(1), (off.enable ? 1u << 31 : 0u) | off.pv_byte);
  env.write(reg::kWinCtrl, reg::win_ctrl(reg::kWinOpRange, 20));
  env.write(reg::kWinCtrl, reg::win_ctrl(reg::kWinOpRange, 36));
  env.run(60);
  expect(env.read(reg::kWinCtrl) == 0, "WIN_CTRL does not read as zero");

  // range registers read back the checkers in force
  for (int n = 0; n < 16; ++n) {
    const kc::RangeCfg& r = env.sb.range(n);
    env.expect_reg(reg::range_bounds(n), static_cast<uint32_t>(r.low) | (static_cast<uint32_t>(r.high) << 16));
    env.expect_reg(reg::range_sel(n), (r.enable ? 1u << 31 : 0u) | r.pv_byte, 0x8000003fu);
  }
  env.sb.on_result = nullptr;
  expect(seen_a > 100 && seen_b > 100, format("the rewritten profile hit its old key %llu times and its new key "
                                              "%llu times",
                                              (unsigned long long)seen_a, (unsigned long long)seen_b));
}

// runs the sequence one command at a time and returns last beat to receipt latencies
std::vector<uint64_t> run_row_sequence(Env& env, const std::vector<kc::EmKey>& family) {
  std::vector<uint64_t> latency;
  auto one = [&](const CommandPtr& command) {
    env.wait_commands();
    const auto& r = env.receipt_of(command);
    expect(r.got.code == rc::kOk, "a command of the same-row sequence did not succeed");
    latency.push_back(r.visible - command->last_beat);
  };
  for (int i = 0; i < 14; ++i) one(env.insert(family[i], 0x100 + i));
  for (int i = 1; i < 4; ++i) one(env.insert(family[i], 0x200 + i, true));
  for (int i = 4; i < 7; ++i) one(env.remove(family[i]));
  for (int i = 14; i < 17; ++i) one(env.insert(family[i], 0x300 + i));
  return latency;
}

void hot_flow_same_row(Env& env) {
  const kc::EmKey base = random_key(env.rng, false);
  const auto family = same_crc_keys(base, 17, env.rng);

  // baseline with no lookups
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  const auto idle = run_row_sequence(env, family);

  // the same sequence while one flow reads the rows being written every cycle
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  const kc::Profile narrow = env.sb.profile(kNarrow);
  env.lookups(
      [&](Rng& rng, Lookup& out) {
        out = lookup_for(kNarrow, narrow, family[0], rng);
        return true;
      },
      1.0);
  env.run(50);
  const auto before = env.snapshot();
  const auto hot = run_row_sequence(env, family);
  const auto after = env.snapshot();
  for (size_t i = 0; i < hot.size(); ++i)
    expect(hot[i] <= idle[i] + kLatency + 8,
           format("command %zu took %llu cycles under the same-row flow against %llu idle", i,
                  (unsigned long long)hot[i], (unsigned long long)idle[i]));
  expect(after.values[cnt::kMntStalls] == before.values[cnt::kMntStalls],
         format("MNT_STALLS rose by %llu under a flow reading the same rows",
                (unsigned long long)(after.values[cnt::kMntStalls] - before.values[cnt::kMntStalls])));
  expect(env.sb.stats().em_hits > 500, "the hot flow did not hit");
  env.quiesce();
  expect_hit_drops_flagged(env);
}

void settle_same_row(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  const auto narrow = same_crc_keys(random_key(env.rng, false), 14, env.rng);
  const auto wide = same_crc_keys(random_key(env.rng, true), 10, env.rng);
  const kc::Profile pn = env.sb.profile(kNarrow), pw = env.sb.profile(kWide);

  std::map<std::array<uint8_t, 18>, std::vector<std::pair<uint16_t, bool>>> results;
  env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
    const kc::Profile& p = f.lookup.profile == kNarrow ? pn : pw;
    results[key_from_pv(p, f.lookup.pv).bytes].push_back({r.epoch, r.em_hit});
  };
  env.lookups(
      [&](Rng& rng, Lookup& out) {
        if (rng.chance(0.6))
          out = lookup_for(kNarrow, pn, narrow[rng.range(0, narrow.size() - 1)], rng);
        else
          out = lookup_for(kWide, pw, wide[rng.range(0, wide.size() - 1)], rng);
        return true;
      },
      1.0);

  // three slots of every bucket, then empty the first bucket so both new keys land in it
  for (int i = 0; i < 12; ++i) env.insert(narrow[i], i);
  for (int i : {0, 4, 8}) env.remove(narrow[i]);
  env.wait_commands();
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  const auto first = env.insert(narrow[12], 0xaaaa12);
  const auto second = env.insert(narrow[13], 0xaaaa13);
  env.wait_commands();

  // the same with wide keys, two pairs of one row
  for (int i = 0; i < 8; ++i) env.insert(wide[i], 0x100 + i);
  for (int i : {0, 4}) env.remove(wide[i]);
  env.wait_commands();
  const auto third = env.insert(wide[8], 0xbbbb08);
  const auto fourth = env.insert(wide[9], 0xbbbb09);
  env.wait_commands();
  env.run(1500);
  env.sb.on_result = nullptr;

  for (const auto& pair : {std::make_pair(first, narrow[12]), std::make_pair(second, narrow[13]),
                           std::make_pair(third, wide[8]), std::make_pair(fourth, wide[9])}) {
    const auto& r = env.receipt_of(pair.first);
    expect(r.got.code == rc::kOk, "a same-row insert did not succeed");
    int hits = 0;
    for (const auto& seen : results[pair.second.bytes]) {
      if (seen.first >= r.got.epoch) {
        expect(seen.second, format("key inserted at epoch %u missed at epoch %u", r.got.epoch, seen.first));
        ++hits;
      } else if (seen.first + 1 == r.got.epoch) {
        expect(!seen.second, format("key inserted at epoch %u hit at epoch %u", r.got.epoch, seen.first));
      }
    }
    expect(hits > 20, "too few lookups after a same-row insert");
  }
}

// failures right after a commit carry the unchanged epoch
void empty_after_commit(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> keys;
  for (int i = 0; i < 16; ++i) keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = keys;
  env.lookups(traffic_source(env, traffic), 1.0);

  for (int round = 0; round < 12; ++round) {
    env.cmd.set_timing(0.0, 1, 0.0, 1);
    env.sink.set_ready(round & 1 ? 1.0 : 0.4);
    const kc::EmKey& key = keys[round];
    const auto commit = env.insert(key, env.rng.u32());
    const auto absent = env.remove(random_key(env.rng, round & 1));
    const auto bad = env.send({header(0x7e, 0, env.next_cookie(), 0)});
    const auto modify = env.insert(key, env.rng.u32());
    const auto absent_after_modify = env.remove(random_key(env.rng, !(round & 1)));
    env.wait_commands();
    const auto& c = env.receipt_of(commit);
    expect(c.want.code == rc::kOk, "the committing insert did not succeed in the model");
    for (const auto& command : {absent, bad}) {
      const auto& r = env.receipt_of(command);
      expect(r.want.epoch == c.want.epoch && r.got.epoch == c.got.epoch,
             "a failing command right after a commit changed the epoch");
      expect(r.want.code == (command == bad ? rc::kBadCommand : rc::kNotFound),
             format("model answers code %u for a failing command", r.want.code));
    }
    const auto& m = env.receipt_of(modify);
    const auto& after = env.receipt_of(absent_after_modify);
    expect(m.want.code == rc::kOk && after.got.epoch == m.got.epoch, "delete after a modify changed the epoch");
    if (round % 3 == 2) env.run(env.rng.range(0, 50));
  }
  env.wait_commands();
  env.run(200);
}

void reset_mid_traffic(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> old_keys;
  for (int i = 0; i < 16; ++i) old_keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = old_keys;
  env.lookups(traffic_source(env, traffic), 1.0);
  for (const auto& key : old_keys) env.insert(key, env.rng.u32());
  env.wait_commands();

  for (int round = 0; round < 2; ++round) {
    // commands, a register read and a write in flight when rst_n falls
    env.cmd.set_timing(0.2, 4, 0.5, 3);
    for (int i = 0; i < 12; ++i) env.insert(random_key(env.rng, i & 1), i);
    env.wait_until([&] { return env.cmd.mid_command() && env.sb.receipts_outstanding() > 0; }, 20000,
                   "a command half sent");
    env.axi.read(reg::kEmCount);
    env.axi.write(reg::kIrqMask, 0x1f);
    env.run(env.rng.range(0, 2));
    const uint64_t init_before = env.sb.stats().init_miss;
    env.assert_reset();
    env.run(env.rng.range(1, 5));

    // offered in the first cycle after rst_n rises
    env.axi.set_timing(1.0, 0, 0);
    env.cmd.set_timing(0.0, 1, 0.0, 1);
    const kc::EmKey fresh = random_key(env.rng, false);
    const auto id = env.axi.read(reg::kId);
    const auto first = env.insert(fresh, 0x5a5a5a);
    traffic->keys = old_keys;
    traffic->keys.push_back(fresh);
    env.release_reset();
    env.step();
    const uint64_t rise = env.clock().rise_cycle();
    expect(rise + 1 == env.cycle(), "rst_n did not rise in the cycle after the release");

    // during the sweep only ID, VERSION and STATUS are answered
    env.wait_op(id, 64, "the ID read offered as rst_n rose");
    expect(id->ar >= rise + 2, "the ID read was taken before the reset synchronizer released");
    expect(id->data == reg::kIdValue && id->resp == reg::kOkay, format("ID read 0x%08x", id->data));
    const auto version = env.wait_op(env.axi.read(reg::kVersion), 64, "a VERSION read during the sweep");
    expect(version->data == reg::kVersionValue, format("VERSION read 0x%08x", version->data));
    const auto status = env.wait_op(env.axi.read(reg::kStatus), 64, "a STATUS read during the sweep");
    expect(!(status->data & reg::kStatusInitDone), "STATUS.init_done set during the sweep");
    env.axi.set_timing(0.7, 3, 2);
    const auto epoch = env.axi.read(reg::kEpoch);
    const auto mask = env.axi.write(reg::kIrqMask, reg::kIrqInitDone);
    env.wait_until([&] { return epoch->done && mask->done; }, 5000, "register accesses held by the sweep");
    const uint64_t end = env.clock().sweep_end();
    expect(epoch->ar + 2 >= end && mask->accepted() + 2 >= end,
           format("EPOCH read or IRQ_MASK write taken in cycle %llu/%llu, the sweep ends in cycle %llu",
                  (unsigned long long)epoch->ar, (unsigned long long)mask->accepted(), (unsigned long long)end));
    expect(epoch->data == 0, "EPOCH not zero after reset");
    env.wait_commands();
    expect(first->first_beat + 2 >= end, "the command offered as rst_n rose was taken during the sweep");
    expect(env.receipt_of(first).got.code == rc::kOk, "the first command after reset did not succeed");

    // register state after reset
    env.run(4);
    expect(env.top().irq == 1, "irq low with the init-done bit set and unmasked");
    env.write(reg::kIrqStatus, reg::kIrqInitDone);
    env.run(4);
    expect(env.top().irq == 0, "irq high after IRQ_STATUS was cleared");
    env.expect_reg(reg::kIrqMask, reg::kIrqInitDone, reg::kIrqAll);
    env.expect_reg(reg::kEpoch, 1, 0xffff);
    env.expect_reg(reg::kEmCount, 1, 0x1ffff);
    env.expect_reg(reg::kEmSeedA, reg::kSeedAReset);
    env.expect_reg(reg::kEmSeedB, reg::kSeedBReset);
    env.expect_reg(reg::kCuckooBound, reg::kCuckooBoundReset, 0x7f);
    env.expect_reg(reg::kErrLogInfo, 0, reg::kLogValid);
    env.expect_reg(reg::kErrInjCtrl, 0, 1);
    for (int n = 0; n < 16; ++n) env.expect_reg(reg::range_sel(n), 0, 0x80000000u);
    env.expect_reg(reg::kStatus, reg::kStatusInitDone, reg::kStatusInitDone);
    const auto counters = env.snapshot();
    expect(counters.values[cnt::kCommands] == 1 && counters.values[cnt::kCommits] == 1,
           "counters not cleared by reset");

    // profiles were cleared; write them again and use the block from empty tables
    expect(env.sb.stats().init_miss > init_before + 2000, "too few vectors saw the sweep");
    auto again = default_traffic(env);
    traffic->narrow_profiles = again->narrow_profiles;
    traffic->wide_profiles = again->wide_profiles;
    env.default_timing();
    for (int i = 0; i < 8; ++i) env.insert(old_keys[i], env.rng.u32());
    env.wait_commands();
    env.run(300);
  }
}

void init_sweep_line_rate(Env& env) {
  env.start();
  auto traffic = std::make_shared<Traffic>();
  traffic->keys.clear();
  traffic->other_profiles = {0, 7, 63};
  env.lookups(traffic_source(env, traffic), 1.0);
  env.run(50);
  env.assert_reset();
  env.run(env.rng.range(1, 4));
  const kc::EmKey key = random_key(env.rng, false);
  const auto queued = env.insert(key, 0x123456);
  env.release_reset();
  env.wait_init();
  const uint64_t end = env.clock().sweep_end();
  env.wait_commands();
  expect(queued->first_beat + 2 >= end, "a command was taken during the sweep");
  expect(env.sb.stats().init_miss + 8 >= kInitSweepCycles,
         format("only %llu results carried init_miss", (unsigned long long)env.sb.stats().init_miss));
  auto pool = default_traffic(env);
  traffic->narrow_profiles = pool->narrow_profiles;
  traffic->wide_profiles = pool->wide_profiles;
  traffic->other_profiles = pool->other_profiles;
  traffic->keys = {key};
  for (int i = 0; i < 8; ++i) {
    traffic->keys.push_back(random_key(env.rng, i & 1));
    env.insert(traffic->keys.back(), i);
  }
  env.wait_commands();
  env.run(300);
  expect(env.sb.stats().em_hits > 100, "lookups after the sweep did not hit");
}

struct EccView {
  uint32_t info = 0;
  uint32_t row = 0;
};

EccView error_log(Env& env) { return {env.read(reg::kErrLogInfo), env.read(reg::kErrLogRow) & 0x1fff}; }

void expect_log(Env& env, bool uncorrectable, const kc::Bucket& bucket, int slot, const std::string& step) {
  const EccView log = error_log(env);
  expect((log.info & reg::kLogValid) && !!(log.info & reg::kLogUncorrectable) == uncorrectable &&
             reg::log_table(log.info) == 0 && static_cast<int>(reg::log_bank(log.info)) == bucket.bank &&
             static_cast<int>(reg::log_slot(log.info)) == slot && static_cast<int>(log.row) == bucket.row,
         format("%s: error log 0x%08x row %u, expected %s bank %d row %d slot %d", step.c_str(), log.info, log.row,
                uncorrectable ? "uncorrectable" : "correctable", bucket.bank, bucket.row, slot));
}

// arms the injector in the block and in the model, with no command running
void arm(Env& env, int slot, bool double_bit, int bit_a, int bit_b) {
  env.wait_commands();
  env.write(reg::kErrInjBits, reg::inj_bits(bit_a, bit_b));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, slot, double_bit));
  env.expect_reg(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, slot, double_bit), reg::kInjCtrlFields);
  env.model.arm_injection(0, slot, double_bit, bit_a, bit_b);
}

void hot_lookups(Env& env, const std::vector<kc::EmKey>& keys) {
  const kc::Profile p = env.sb.profile(kNarrow);
  env.lookups(
      [&env, keys, p](Rng& rng, Lookup& out) {
        out = lookup_for(kNarrow, p, keys[rng.range(0, keys.size() - 1)], rng);
        return true;
      },
      1.0);
}

// quiescent lookups of the keys; the ecc counters must move by what the model counts
void ecc_quiet_check(Env& env, const std::vector<kc::EmKey>& keys, const std::string& step) {
  env.quiesce();
  const auto before = env.snapshot();
  const Tally t0 = env.sb.tally();
  hot_lookups(env, keys);
  env.run(300);
  env.quiesce();
  const auto after = env.snapshot();
  const Tally t1 = env.sb.tally();
  const uint64_t corrected = after.values[cnt::kEccCorrected] - before.values[cnt::kEccCorrected];
  const uint64_t uncorrectable = after.values[cnt::kEccUncorrectable] - before.values[cnt::kEccUncorrectable];
  expect(
      corrected == t1.ecc_corrected - t0.ecc_corrected && uncorrectable == t1.ecc_uncorrectable - t0.ecc_uncorrectable,
      format("%s: ECC counters moved by %llu/%llu over quiet lookups, the model counts %llu/%llu", step.c_str(),
             (unsigned long long)corrected, (unsigned long long)uncorrectable,
             (unsigned long long)(t1.ecc_corrected - t0.ecc_corrected),
             (unsigned long long)(t1.ecc_uncorrectable - t0.ecc_uncorrectable)));
}

void ecc_inject(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.sb.track_ecc(true);
  env.sink.set_ready(1.0);
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
  const uint32_t seed_a = env.read(reg::kEmSeedA), seed_b = env.read(reg::kEmSeedB);
  const auto family = same_crc_keys(random_key(env.rng, false), 8, env.rng);
  const auto buckets = kc::em_candidates(family[0], seed_a, seed_b);
  const kc::EmKey unrelated = random_key(env.rng, false);

  // one entry in slot 0 of each of the four buckets
  for (int i = 0; i < 4; ++i) env.insert(family[i], 0x1000 + i);
  env.wait_commands();

  // single-bit flip of slot 0 in the first bucket while a new entry goes into slot 1
  arm(env, 0, false, 7, 0);
  auto s0 = env.snapshot();
  hot_lookups(env, {family[0], family[4]});
  env.insert(family[4], 0x1004);
  env.wait_commands();
  env.quiesce();
  env.expect_reg(reg::kErrInjCtrl, 0, 1);
  expect(!env.model.injection_armed(), "the model did not use the injection");
  auto s1 = env.snapshot();
  const uint32_t irq1 = env.read(reg::kIrqStatus);
  expect((irq1 & reg::kIrqCorrected) && !(irq1 & reg::kIrqUncorrectable),
         format("IRQ_STATUS 0x%02x after a single-bit error", irq1));
  expect_log(env, false, buckets[0], 0, "single-bit");
  expect(s1.values[cnt::kEccCorrected] > s0.values[cnt::kEccCorrected] &&
             s1.values[cnt::kEccUncorrectable] == s0.values[cnt::kEccUncorrectable],
         "ECC counters after a single-bit error");
  ecc_quiet_check(env, {family[0], family[4], family[1]}, "after the single-bit error");
  expect(env.sb.stats().em_errors == 0, "em_err set by a correctable error");

  // double-bit flip of slot 0 in the second bucket, replacing the logged correctable event
  arm(env, 0, true, 3, 50);
  hot_lookups(env, {family[1], family[0]});
  env.insert(family[5], 0x1005);
  env.wait_commands();
  env.quiesce();
  env.expect_reg(reg::kErrInjCtrl, 0, 1);
  const uint32_t irq2 = env.read(reg::kIrqStatus);
  expect(irq2 & reg::kIrqUncorrectable, format("IRQ_STATUS 0x%02x after a double-bit error", irq2));
  expect_log(env, true, buckets[1], 0, "double-bit");
  ecc_quiet_check(env, {family[0], family[1], family[5]}, "after the double-bit error");
  expect(env.sb.stats().em_errors > 0, "no lookup reported em_err over an uncorrectable slot");

  // log clear and the interrupt bits
  env.write(reg::kErrLogClear, 1);
  env.expect_reg(reg::kErrLogInfo, 0, reg::kLogValid);
  env.write(reg::kIrqStatus, reg::kIrqCorrected | reg::kIrqUncorrectable | reg::kIrqHitDrop);
  env.expect_reg(reg::kIrqStatus, 0, reg::kIrqCorrected | reg::kIrqUncorrectable);
  env.write(reg::kIrqMask, reg::kIrqUncorrectable);
  env.run(3);
  expect(env.top().irq == 0, "irq high with nothing pending");
  hot_lookups(env, {family[2]});
  env.run(50);
  env.drain_lookups();
  env.run(3);
  expect(env.top().irq == 1, "irq low after an unmasked uncorrectable error");
  expect_log(env, true, buckets[1], 0, "after clear");

  // changes needing the broken bucket fail; the engine's reads raise the irq and the log but no counter
  env.write(reg::kErrLogClear, 1);
  env.write(reg::kIrqStatus, reg::kIrqAll);
  const auto before_refused = env.snapshot();
  std::vector<CommandPtr> refused = {env.insert(family[6], 1), env.remove(family[1]), env.remove(family[0]),
                                     env.insert(family[2], 2)};
  const auto fine = env.insert(unrelated, 3);
  env.wait_commands();
  for (const auto& command : refused) {
    const auto& r = env.receipt_of(command);
    expect(r.want.code == rc::kUncorrectable,
           format("the model answers code %u for a change needing an uncorrectable bucket", r.want.code));
  }
  expect(env.receipt_of(fine).got.code == rc::kOk, "an unrelated insert failed");
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);
  const auto after_refused = env.snapshot();
  const uint64_t engine_reads =
      after_refused.values[cnt::kEccUncorrectable] - before_refused.values[cnt::kEccUncorrectable];
  const uint32_t engine_irq = env.read(reg::kIrqStatus);
  const EccView engine_log = error_log(env);
  expect(engine_irq & reg::kIrqUncorrectable, "IRQ_STATUS bit 1 not set by the update engine's reads");
  expect_log(env, true, buckets[1], 0, "update engine read");
  expect(engine_reads == 0,
         format("%zu commands read the broken slot: ECC_UNCORRECTABLE rose by %llu, IRQ_STATUS 0x%02x, error log "
                "0x%08x row %u",
                refused.size(), (unsigned long long)engine_reads, engine_irq, engine_log.info, engine_log.row));

  // equal positions cancel and a position past the codeword flips nothing
  env.write(reg::kIrqMask, 0);
  env.write(reg::kErrLogClear, 1);
  env.write(reg::kIrqStatus, reg::kIrqAll);
  const auto quiet = same_crc_keys(random_key(env.rng, false), 3, env.rng);
  arm(env, 0, true, 9, 9);
  hot_lookups(env, {quiet[0]});
  env.insert(quiet[0], 0x2000);
  arm(env, 1, false, 120, 0);
  env.insert(quiet[1], 0x2001);
  env.wait_commands();
  env.quiesce();
  env.expect_reg(reg::kIrqStatus, 0, reg::kIrqCorrected | reg::kIrqUncorrectable);
  env.expect_reg(reg::kErrLogInfo, 0, reg::kLogValid);

  // double-bit flip of the new entry's own slot
  const auto own = same_crc_keys(random_key(env.rng, false), 2, env.rng);
  const auto own_buckets = kc::em_candidates(own[0], seed_a, seed_b);
  const uint64_t errors_before = env.sb.stats().em_errors;
  arm(env, 0, true, 20, 90);
  hot_lookups(env, {own[0], own[1]});
  env.insert(own[0], 0x3000);
  env.wait_commands();
  env.run(100);
  env.quiesce();
  const uint32_t irq3 = env.read(reg::kIrqStatus);
  expect(env.sb.stats().em_errors > errors_before, "no em_err while the new entry's own slot was broken");
  expect(irq3 & reg::kIrqUncorrectable, "em_err results without the IRQ_STATUS bit");
  expect_log(env, true, own_buckets[0], 0, "own slot");

  // a later uncorrectable event elsewhere does not replace the first
  hot_lookups(env, {family[0], family[3]});
  env.run(100);
  env.drain_lookups();
  expect_log(env, true, own_buckets[0], 0, "after a second uncorrectable event");
  ecc_quiet_check(env, {own[0], own[1]}, "after an error in the new entry's slot");

  // single-bit flip of the new entry's own slot
  const auto single = same_crc_keys(random_key(env.rng, false), 2, env.rng);
  arm(env, 0, false, 64, 0);
  hot_lookups(env, {single[0], single[1]});
  env.insert(single[0], 0x4000);
  env.wait_commands();
  env.run(100);
  ecc_quiet_check(env, {single[0]}, "after a single-bit error in the new entry's slot");
}

// the end notice of the rehash started by cookie
void wait_rehash_end(Env& env, uint16_t cookie, uint64_t timeout = 400000) {
  env.wait_until([&] { return env.sb.find_notice(cookie, rc::kOk) != nullptr; }, timeout, "the rehash end notice");
}

uint32_t rehash_status(Env& env) { return env.read(reg::kRehashStatus); }

void malformed(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> keys;
  for (int i = 0; i < 12; ++i) keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = keys;
  env.lookups(traffic_source(env, traffic), 1.0);
  for (int i = 0; i < 6; ++i) env.insert(keys[i], 0x100 + i);
  env.wait_commands();

  struct Case {
    std::string name;
    std::vector<uint64_t> beats;
  };
  std::vector<Case> cases;
  auto cookie = [&] { return env.next_cookie(); };
  auto insert_beats = [&](const kc::EmKey& key) {
    return kc::cmd_em_insert(key, env.rng.u32() & 0xffffff, false, cookie());
  };
  auto delete_beats = [&](const kc::EmKey& key) { return kc::cmd_em_delete(key, cookie()); };

  // unknown and unbuilt opcodes
  for (uint8_t opcode : {0x00, 0x04, 0x0f, 0x12, 0x13, 0x22, 0x50, 0x7f, 0x80, 0xff})
    cases.push_back({format("opcode 0x%02x", opcode), {header(opcode, 0, cookie(), env.rng.u32())}});
  cases.push_back({"opcode 0x12 with key beats", {header(0x12, 0, cookie(), 0), env.rng.u64(), 0x42}});
  cases.push_back({"unbuilt opcode AUDIT", {header(op::kAudit, 0, cookie(), 0)}});
  cases.push_back({"COMMIT with no transaction", {header(op::kCommit, 0, cookie(), 0)}});
  cases.push_back({"ABORT with no transaction", {header(op::kAbort, 0, cookie(), 0)}});
  cases.push_back({"BEGIN with two beats", {header(op::kBegin, 1, cookie(), 0), 0}});
  cases.push_back({"SET_SPLIT with two beats", {header(op::kSetSplit, 0, cookie(), 100), 0}});
  cases.push_back({"ACL_GROUP cut to one beat", {header(op::kAclGroup, 0, cookie(), 1)}});
  cases.push_back({"LPM_INSERT cut to two beats", {header(op::kLpmInsert, 0, cookie(), (24u << 16) | 7), 5}});
  cases.push_back({"LPM_DELETE with four beats", {header(op::kLpmDelete, 1, cookie(), 64u << 16), 3, 7, 9}});
  cases.push_back({"ACL_INSERT cut to three beats", {header(op::kAclInsert, 0, cookie(), 0), 1, env.rng.u64()}});
  {
    kc::AclRule rule;
    rule.wide = true;
    rule.mask[0] = 0xff;
    auto wide = kc::cmd_acl_delete(rule, cookie());
    cases.push_back({"wide ACL_DELETE cut to eight beats", std::vector<uint64_t>(wide.begin(), wide.begin() + 8)});
    rule.wide = false;
    auto narrow = kc::cmd_acl_insert(rule, cookie());
    narrow[1] |= 1ull << 24;
    cases.push_back({"ACL_INSERT action padding", narrow});
    narrow = kc::cmd_acl_insert(rule, cookie());
    narrow[4] |= 1ull << 32;
    cases.push_back({"ACL_INSERT value padding", narrow});
  }

  // short commands
  for (int wide = 0; wide < 2; ++wide) {
    const kc::EmKey key = random_key(env.rng, wide);
    auto full = insert_beats(key);
    for (size_t n = 1; n < full.size(); ++n)
      cases.push_back({format("insert %s cut to %zu beats", wide ? "wide" : "narrow", n),
                       std::vector<uint64_t>(full.begin(), full.begin() + n)});
    auto del = delete_beats(key);
    cases.push_back({"delete cut short", std::vector<uint64_t>(del.begin(), del.end() - 1)});
  }

  // long commands answered once
  for (int wide = 0; wide < 2; ++wide) {
    for (int extra : {1, 2, 5}) {
      auto beats = env.rng.chance(0.5) ? insert_beats(keys[wide]) : delete_beats(keys[wide + 2]);
      for (int e = 0; e < extra; ++e) beats.push_back(env.rng.u64());
      cases.push_back({format("%s command with %d extra beats", wide ? "wide" : "narrow", extra), beats});
    }
  }
  // width flag disagreeing with the beat count
  {
    auto beats = insert_beats(random_key(env.rng, false));
    beats[kHeader] |= 1ull << 48;
    cases.push_back({"narrow key flagged wide", beats});
    auto wide_beats = insert_beats(random_key(env.rng, true));
    wide_beats[kHeader] &= ~(1ull << 48);
    cases.push_back({"wide key flagged narrow", wide_beats});
  }

  // padding bits set
  for (int bit : {8, 9, 31, 55, 63}) {
    const kc::EmKey key = random_key(env.rng, false);
    auto beats = env.rng.chance(0.5) ? insert_beats(key) : delete_beats(keys[0]);
    beats[2] |= 1ull << bit;
    cases.push_back({format("narrow padding bit %d", bit), beats});
  }
  for (int bit : {16, 17, 40, 63}) {
    const kc::EmKey key = random_key(env.rng, true);
    auto beats = env.rng.chance(0.5) ? insert_beats(key) : delete_beats(keys[1]);
    beats[3] |= 1ull << bit;
    cases.push_back({format("wide padding bit %d", bit), beats});
  }

  // random order, with a good command after every long one
  std::vector<size_t> order(cases.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  for (size_t i = order.size(); i > 1; --i) std::swap(order[i - 1], order[env.rng.range(0, i - 1)]);
  env.write(reg::kIrqStatus, reg::kIrqAll);
  std::vector<std::pair<size_t, CommandPtr>> sent;
  std::vector<CommandPtr> good;
  for (size_t i : order) {
    sent.push_back({i, env.send(cases[i].beats)});
    if (env.rng.chance(0.4) || cases[i].name.find("extra") != std::string::npos) {
      const kc::EmKey& key = keys[env.rng.range(0, keys.size() - 1)];
      good.push_back(env.rng.chance(0.5) ? env.insert(key, env.rng.u32()) : env.remove(key));
    }
    throttle(env, 8);
  }
  env.wait_commands();
  for (const auto& s : sent) {
    const auto& r = env.receipt_of(s.second);
    expect(r.want.code == rc::kBadCommand,
           format("the model answers code %u to \"%s\"", r.want.code, cases[s.first].name.c_str()));
    expect(r.got.cookie == cookie_of(cases[s.first].beats), "BAD_COMMAND cookie");
  }
  for (const auto& command : good)
    expect(env.receipt_of(command).got.code != rc::kBadCommand, "a good command after a malformed one was refused");

  // a second rehash while one runs
  const uint16_t first = env.next_cookie();
  env.send(kc::cmd_rehash(env.rng.range(0, 1), env.rng.u32(), first));
  auto second = env.send(kc::cmd_rehash(env.rng.range(0, 1), env.rng.u32(), env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(second).got.code == rc::kBadCommand, "a REHASH while a rehash runs was not refused");
  wait_rehash_end(env, first);
  env.expect_reg(reg::kIrqStatus, reg::kIrqBadCommand, reg::kIrqBadCommand);
  env.write(reg::kIrqStatus, reg::kIrqBadCommand);
  env.expect_reg(reg::kIrqStatus, 0, reg::kIrqBadCommand);
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);

  // register accesses off the map or to read-only registers
  for (uint16_t addr : {0x002c, 0x003c, 0x0048, 0x004c, 0x0054, 0x0180, 0x0204, 0x03b0, 0x0ffc, 0xfffc}) {
    env.read(addr, reg::kSlvErr);
    env.write(addr, env.rng.u32(), reg::kSlvErr);
  }
  // read-write registers keep their own bits
  env.write(reg::kCuckooBound, 100);
  env.expect_reg(reg::kCuckooBound, 64, 0x7f);
  env.write(reg::kCuckooBound, 5);
  env.expect_reg(reg::kCuckooBound, 5, 0x7f);
  env.write(reg::kCuckooBound, 0x7f);
  env.expect_reg(reg::kCuckooBound, 64, 0x7f);
  env.write(reg::kIrqMask, 0xffffffff);
  env.expect_reg(reg::kIrqMask, reg::kIrqAll, reg::kIrqAll);
  env.write(reg::kIrqMask, 0);
  env.expect_reg(reg::kIrqMask, 0, reg::kIrqAll);
  for (int w : {0, 7, 29, 30, 31}) {
    const uint32_t value = env.rng.u32();
    env.write(reg::win_data(w), value);
    env.expect_reg(reg::win_data(w), value);
  }
  const uint32_t bits = reg::inj_bits(env.rng.range(0, 1023), env.rng.range(0, 1023));
  env.write(reg::kErrInjBits, bits);
  env.expect_reg(reg::kErrInjBits, bits, KC_ERR_INJ_BIT_A_MASK | KC_ERR_INJ_BIT_B_MASK);
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(false, 0, 5, true));
  env.expect_reg(reg::kErrInjCtrl, reg::inj_ctrl(false, 0, 5, true), reg::kInjCtrlFields);
  env.write(reg::kErrInjCtrl, 0);
  for (uint16_t addr : {reg::kId, reg::kVersion, reg::kEpoch, reg::kEmCount, reg::range_bounds(3)}) {
    const uint32_t before = env.read(addr);
    env.write(addr, ~before);
    env.expect_reg(addr, before);
  }
  env.run(100);
}

void rcpt_backpressure(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> keys;
  for (int i = 0; i < 40; ++i) keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = keys;
  env.lookups(traffic_source(env, traffic), 0.7);
  env.cmd.set_timing(0.0, 1, 0.0, 1);

  for (int round = 0; round < 2; ++round) {
    env.sink.hold(true);
    const size_t received = env.sb.receipts().size();
    const uint64_t sent_before = env.sb.tally().commands_sent;
    const uint64_t beats_before = env.cmd.beats_accepted();
    std::vector<CommandPtr> batch;
    for (int i = 0; i < 110; ++i) {
      const kc::EmKey& key = keys[env.rng.range(0, keys.size() - 1)];
      if (env.rng.chance(0.7))
        batch.push_back(env.insert(key, env.rng.u32()));
      else
        batch.push_back(env.remove(key));
    }
    uint64_t last_beats = env.cmd.beats_accepted(), still = 0;
    env.wait_until(
        [&] {
          if (env.cmd.beats_accepted() != last_beats) {
            last_beats = env.cmd.beats_accepted();
            still = 0;
          }
          return ++still > 400;
        },
        30000, "the command stream to stall");
    expect(env.cmd.busy(), "all commands were taken with the receipt stream held");
    expect(env.sb.receipts().size() == received, "a receipt was taken while tready was low");
    const uint64_t taken = env.sb.tally().commands_sent - sent_before;
    expect(taken >= kRcptQueueBeats, format("the stream stalled after %llu commands", (unsigned long long)taken));

    // tready falls only with 64 beats queued behind the commands that own the 64 receipts
    uint64_t answered_beats = 0;
    for (size_t i = 0; i < static_cast<size_t>(kRcptQueueBeats); ++i) answered_beats += batch[i]->beats.size();
    const uint64_t queued = env.cmd.beats_accepted() - beats_before - answered_beats;
    expect(queued + 4 >= kCmdQueueBeats,
           format("the command stream stalled with only %llu beats queued", (unsigned long long)queued));
    const uint32_t status = env.read(reg::kStatus);
    expect((status & reg::kStatusRcptFull) && !(status & reg::kStatusCmdEmpty),
           format("STATUS 0x%02x with the receipt queue full", status));
    env.run(200);
    expect(env.sb.receipts().size() == received, "a receipt was taken while tready was low");

    // receipts count as the engine queues them, so the held ones are in a snapshot
    const auto held = env.snapshot();
    uint64_t counted = 0;
    for (int code = 0; code < rc::kCodes; ++code) counted += held.values[cnt::kReceipts + code];
    expect(counted == received + kRcptQueueBeats,
           format("RECEIPTS counters sum to %llu with %zu receipts taken and %d queued", (unsigned long long)counted,
                  received, kRcptQueueBeats));
    env.sink.hold(false);
    env.sink.set_ready(round ? 0.3 : 1.0);
    env.wait_commands();
    expect(env.sb.receipts().size() == received + 110, "receipts lost");
    const uint32_t idle = env.read(reg::kStatus);
    expect(!(idle & reg::kStatusRcptFull) && (idle & reg::kStatusCmdEmpty) && !(idle & reg::kStatusBusy),
           format("STATUS 0x%02x when idle", idle));
  }
  env.run(100);
}

void expect_counter(const Env::Snapshot& s, int k, uint64_t low, uint64_t high, const char* name) {
  expect(s.values[k] >= low && s.values[k] <= high,
         format("counter %s is %llu, expected %llu..%llu", name, (unsigned long long)s.values[k],
                (unsigned long long)low, (unsigned long long)high));
}

void check_counters(const Env::Snapshot& s, bool exact) {
  const Tally& lo = s.low;
  const Tally& hi = exact ? s.low : s.high;
  expect_counter(s, cnt::kLookups, lo.results, hi.results, "LOOKUPS");
  expect_counter(s, cnt::kEmHits, lo.em_hits, hi.em_hits, "EM_HITS");
  expect_counter(s, cnt::kStashHits, lo.stash_hits, hi.stash_hits, "STASH_HITS");
  expect_counter(s, cnt::kLpmHits, 0, 0, "LPM_HITS");
  expect_counter(s, cnt::kAclHits, 0, 0, "ACL_HITS");
  expect_counter(s, cnt::kEccCorrected, 0, 0, "ECC_CORRECTED");
  expect_counter(s, cnt::kEccUncorrectable, 0, 0, "ECC_UNCORRECTABLE");
  uint64_t receipts_low = 0;
  for (int code = 0; code < rc::kCodes; ++code) {
    receipts_low += lo.receipts[code];
    expect_counter(s, cnt::kReceipts + code, lo.receipts[code], hi.receipts[code],
                   format("RECEIPTS[%d]", code).c_str());
  }
  if (exact) {
    expect_counter(s, cnt::kCommands, lo.commands_sent, lo.commands_sent, "COMMANDS");
    expect_counter(s, cnt::kCommits, lo.receipts[rc::kOk], lo.receipts[rc::kOk], "COMMITS");
  } else {
    expect_counter(s, cnt::kCommands, receipts_low, s.high.commands_started, "COMMANDS");
    expect_counter(s, cnt::kCommits, lo.receipts[rc::kOk], s.high.ok_sent, "COMMITS");
  }
  expect_counter(s, cnt::kAborts, 0, 0, "ABORTS");
  expect_counter(s, cnt::kAged, 0, 0, "AGED");
}

void counters(Env& env) {
  env.start();
  const auto initial = env.snapshot();
  for (int k = 0; k < cnt::kCount; ++k)
    if (k != cnt::kMntStalls && k != cnt::kHitDrops)
      expect(initial.values[k] == 0,
             format("counter %d is %llu after reset", k, (unsigned long long)initial.values[k]));

  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> keys;
  for (int i = 0; i < 24; ++i) keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = keys;
  env.lookups(traffic_source(env, traffic), 0.8);

  // two of a full family overflow into the stash
  const auto family = same_crc_keys(random_key(env.rng, false), 18, env.rng);
  for (const auto& key : family) env.insert(key, env.rng.u32());
  env.wait_commands();
  traffic->keys.insert(traffic->keys.end(), family.begin(), family.end());

  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 40; ++i) {
      const kc::EmKey& key = keys[env.rng.range(0, keys.size() - 1)];
      const int choice = env.rng.range(0, 9);
      if (choice < 6)
        env.insert(key, env.rng.u32());
      else if (choice < 9)
        env.remove(key);
      else
        env.send({header(0x77, 0, env.next_cookie(), 0)});
      throttle(env, 6);
    }
    check_counters(env.snapshot(), false);
    env.quiesce();
    const auto s = env.snapshot();
    check_counters(s, true);
    expect(s.values[cnt::kCommits] == env.read(reg::kEpoch), "COMMITS differs from EPOCH");

    // the snapshot stays put until the next CNT_SNAPSHOT write
    env.lookups(traffic_source(env, traffic), 0.8);
    env.run(200);
    expect(env.read(reg::cnt_lo(cnt::kLookups)) == static_cast<uint32_t>(s.values[cnt::kLookups]),
           "CNT_LO changed without a snapshot");
  }
  expect_hit_drops_flagged(env);
  expect(env.sb.tally().stash_hits > 0, "no lookup hit the stash");
  expect(env.sb.tally().receipts[rc::kBadCommand] > 0 && env.sb.tally().receipts[rc::kNotFound] > 0,
         "the receipt codes were not exercised");
}

void stash_overflow(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  const auto narrow = same_crc_keys(random_key(env.rng, false), 16 + 40 + 1, env.rng);
  const auto wide = same_crc_keys(random_key(env.rng, true), 8 + 20 + 1, env.rng);
  auto traffic = std::make_shared<Traffic>();
  traffic->keys = narrow;
  traffic->keys.insert(traffic->keys.end(), wide.begin(), wide.end());
  traffic->random_share = 0.02;
  uint64_t stash_results = 0;
  env.sb.on_result = [&](const InFlight&, const kc::Record& r) { stash_results += r.em_stash; };
  env.lookups(traffic_source(env, traffic), 1.0);

  // codes the specification gives for the scenario; the receipts themselves are checked against the model
  auto expect_code = [&](const CommandPtr& command, uint8_t code, const std::string& what) {
    env.wait_commands();
    const auto& r = env.receipt_of(command);
    expect(r.want.code == code,
           format("%s: model answers %u, the specification gives %u", what.c_str(), r.want.code, code));
  };
  // a new key of a full family chains inside its own buckets until the bound, then rolls back
  auto expect_rollback = [&](const CommandPtr& command, uint8_t code, const std::string& what) {
    expect_code(command, code, what);
    const kc::Trace& t = env.model.last_trace();
    expect(t.chain && t.rolled_back && t.displacements == kc::kCuckooBoundMax && t.settles.empty(),
           format("%s: the model ran %d displacements, rolled back %d", what.c_str(), t.displacements, t.rolled_back));
  };

  // buckets first, then the 60 overflow entries, each after a rolled-back chain
  std::vector<CommandPtr> bucketed;
  for (int i = 0; i < 16; ++i) bucketed.push_back(env.insert(narrow[i], 0x10000 + i));
  for (int i = 0; i < 8; ++i) bucketed.push_back(env.insert(wide[i], 0x20000 + i));
  for (const auto& command : bucketed) expect_code(command, rc::kOk, "filling the buckets");
  expect(env.model.chain_stats().chains == 0, "a chain ran while the buckets had room");
  const uint64_t stash_before = stash_results;
  env.run(100);
  expect(stash_results == stash_before, "an entry in its bucket hit as a stash entry");

  std::vector<CommandPtr> stashed;
  for (int i = 0; i < 40; ++i) {
    stashed.push_back(env.insert(narrow[16 + i], 0x30000 + i));
    if (i < 20) stashed.push_back(env.insert(wide[8 + i], 0x40000 + i));
  }
  for (const auto& command : stashed) expect_code(command, rc::kOk, "filling the stash");
  const kc::ChainStats& chains = env.model.chain_stats();
  expect(chains.rollbacks == 60 && chains.successes == 0 && chains.displacements == 60u * kc::kCuckooBoundMax,
         format("the model ran %llu chains with %llu rollbacks to fill the stash", (unsigned long long)chains.chains,
                (unsigned long long)chains.rollbacks));
  for (int i = 16; i < 56; ++i)
    expect(env.model.locate(narrow[i]).stash, "a narrow key that overflowed is not in the stash");
  env.expect_reg(reg::kEmCount, 84, 0x1ffff);
  env.run(300);
  expect(stash_results > stash_before + 50, "no em_stash result from stashed entries");

  // full: new keys chain and fail, modifies never chain
  expect_rollback(env.insert(narrow[56], 1), rc::kChainTooLong, "narrow insert with the stash full");
  expect_rollback(env.insert(wide[28], 2), rc::kChainTooLong, "wide insert with the stash full");
  expect_code(env.insert(narrow[20], 3), rc::kTableFull, "modify of a stash entry with no room");
  expect_code(env.insert(narrow[3], 4), rc::kTableFull, "modify of a bucket entry with no room");
  expect_code(env.insert(wide[2], 5, true), rc::kTableFull, "modify of a wide bucket entry with no room");
  expect(!env.model.last_trace().chain, "a modify ran a chain");

  // free one entry at a time
  expect_code(env.remove(narrow[30]), rc::kOk, "delete of a stash entry");
  expect_rollback(env.insert(narrow[56], 6), rc::kOk, "insert into the freed stash entry");
  expect_rollback(env.insert(wide[28], 7), rc::kChainTooLong, "wide insert after the stash refilled");
  expect_code(env.remove(narrow[5]), rc::kOk, "delete of a bucket entry");
  expect_code(env.insert(narrow[20], 8), rc::kOk, "modify of a stash entry with a bucket slot free");
  expect_code(env.remove(wide[10]), rc::kOk, "delete of a wide stash entry");
  expect_rollback(env.insert(wide[28], 9), rc::kOk, "wide insert into the freed stash entry");
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);
  env.run(300);
  env.sb.on_result = nullptr;
}

bool same_bucket(const kc::Bucket& a, const kc::Bucket& b) { return a.bank == b.bank && a.row == b.row; }

// a random key with the bucket among its candidates and no other candidate among the avoided buckets
bool find_key_sharing(Env& env, bool wide, const kc::Bucket& bucket, const std::vector<kc::Bucket>& avoid,
                      kc::EmKey& found) {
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
    if (has && !clash) {
      found = key;
      return true;
    }
  }
  return false;
}

kc::EmKey key_sharing(Env& env, bool wide, const kc::Bucket& bucket, const std::vector<kc::Bucket>& avoid) {
  kc::EmKey key;
  if (!find_key_sharing(env, wide, bucket, avoid, key)) throw TestFail("no key found that shares the bucket");
  return key;
}

// lookups at one per cycle, mostly of the entries that the last command's chain moves
void moving_lookups(Env& env, const std::vector<kc::EmKey>& pool) {
  const kc::Profile narrow = env.sb.profile(kNarrow), wide = env.sb.profile(kWide);
  env.lookups(
      [&env, pool, narrow, wide](Rng& rng, Lookup& out) {
        const auto& moved = env.model.last_trace().moved;
        const bool hot = !moved.empty() && rng.chance(0.9);
        const kc::EmKey& key = hot ? moved[rng.range(0, moved.size() - 1)] : pool[rng.range(0, pool.size() - 1)];
        out = lookup_for(key.wide ? kWide : kNarrow, key.wide ? wide : narrow, key, rng);
        return true;
      },
      1.0);
}

size_t stash_entries(Env& env, const std::vector<kc::EmKey>& keys) {
  size_t n = 0;
  for (const auto& key : keys) n += env.model.locate(key).stash;
  return n;
}

void print_chain_stats(Env& env) {
  const kc::ChainStats& c = env.model.chain_stats();
  std::printf("chains %llu (%llu placed, %llu rolled back), %llu displacements, longest %llu, %llu compactions; "
              "%llu lookups of moving entries, %llu of them from the stash\n",
              (unsigned long long)c.chains, (unsigned long long)c.successes, (unsigned long long)c.rollbacks,
              (unsigned long long)c.displacements, (unsigned long long)c.longest, (unsigned long long)c.compactions,
              (unsigned long long)env.sb.stats().moving_lookups, (unsigned long long)env.sb.stats().moving_stash);
}

// a tree of families that share buckets: a hub, one family on each hub bucket and one on each other bucket of
// those, churned near capacity so that chains walk from family to family
void cuckoo_moves(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  env.sink.set_ready(0.9);

  std::vector<std::vector<kc::EmKey>> families;
  std::vector<kc::Bucket> used;
  auto add_family = [&](const kc::EmKey& base, int count) {
    const auto c = kc::em_candidates(base, env.model.seed_a(), env.model.seed_b());
    used.insert(used.end(), c.begin(), c.end());
    families.push_back(same_crc_keys(base, count, env.rng));
  };
  add_family(random_key(env.rng, false), 24);
  const auto hub = kc::em_candidates(families[0][0], env.model.seed_a(), env.model.seed_b());
  for (int i = 0; i < 4; ++i) add_family(key_sharing(env, i & 1, hub[i], used), i & 1 ? 8 : 12);
  for (int i = 1; i <= 4; ++i) {
    const auto c = kc::em_candidates(families[i][0], env.model.seed_a(), env.model.seed_b());
    // a bucket whose row is taken around it by other families may have no such key
    for (const auto& outer : c) {
      kc::EmKey base;
      if (!same_bucket(outer, hub[i - 1]) && find_key_sharing(env, env.rng.chance(0.25), outer, used, base))
        add_family(base, 12);
    }
  }
  std::vector<kc::EmKey> all;
  for (const auto& f : families) all.insert(all.end(), f.begin(), f.end());
  moving_lookups(env, all);

  auto run = [&](const CommandPtr& command) {
    env.wait_commands();
    env.run(env.rng.range(0, 30));
    return env.receipt_of(command).want.code;
  };

  // the outer families first, then hub keys until their buckets overflow
  for (size_t f = 5; f < families.size(); ++f)
    for (size_t i = 0; i < families[f].size() / 2; ++i) env.insert(families[f][i], env.rng.u32(), env.rng.chance(0.2));
  env.wait_commands();
  for (size_t f = 1; f < 5; ++f)
    for (size_t i = 0; i < families[f].size() / 2; ++i) run(env.insert(families[f][i], env.rng.u32()));
  for (int i = 0; i < 12; ++i) run(env.insert(families[0][i], env.rng.u32()));

  // churn near capacity: inserts that the model places after a chain come first, plain inserts only below 90%
  // of the slots, and deletes open holes for the chains and keep the stash nearly empty
  std::vector<kc::Bucket> buckets;
  for (const auto& b : used)
    if (std::none_of(buckets.begin(), buckets.end(), [&](const kc::Bucket& x) { return same_bucket(x, b); }))
      buckets.push_back(b);
  const size_t capacity = buckets.size() * 4;
  for (int n = 0; n < 1000; ++n) {
    std::vector<size_t> present, absent, stashed;
    size_t slots = 0;
    for (size_t i = 0; i < all.size(); ++i) {
      const kc::Location where = env.model.locate(all[i]);
      (where.found ? present : absent).push_back(i);
      if (where.stash) stashed.push_back(i);
      if (where.found && !where.stash) slots += all[i].wide ? 2 : 1;
    }
    if (stashed.size() > 6) {
      run(env.remove(all[stashed[env.rng.range(0, stashed.size() - 1)]]));
      continue;
    }
    int pick = -1, plain = -1;
    for (int tries = 0; tries < 48 && pick < 0 && !absent.empty(); ++tries) {
      const size_t i = absent[env.rng.range(0, absent.size() - 1)];
      const kc::Trace t = env.model.trial(kc::cmd_em_insert(all[i], 1, false, 0));
      if (t.chain && !t.rolled_back) pick = static_cast<int>(i);
      if (!t.chain && !t.writes.empty()) plain = static_cast<int>(i);
    }
    if (pick < 0 && slots * 10 < capacity * 9) pick = plain;
    if (env.rng.chance(0.1) && !present.empty())
      run(env.insert(all[present[env.rng.range(0, present.size() - 1)]], env.rng.u32()));
    else if (pick >= 0)
      run(env.insert(all[pick], env.rng.u32(), env.rng.chance(0.2)));
    else if (!present.empty())
      run(env.remove(all[present[env.rng.range(0, present.size() - 1)]]));
  }

  // hub keys until chains roll back
  for (size_t i = 0; i < families[0].size() && env.model.chain_stats().rollbacks < 3; ++i)
    if (!env.model.locate(families[0][i]).found) run(env.insert(families[0][i], env.rng.u32()));
  env.run(200);
  print_chain_stats(env);

  const kc::ChainStats& c = env.model.chain_stats();
  expect(c.chains >= 60 && c.successes >= 40 && c.rollbacks >= 3 && c.displacements >= 400,
         format("too few chains for the test to mean anything: %llu chains, %llu placed, %llu rolled back, %llu "
                "displacements",
                (unsigned long long)c.chains, (unsigned long long)c.successes, (unsigned long long)c.rollbacks,
                (unsigned long long)c.displacements));
  expect(env.sb.stats().moving_lookups > 10000,
         format("only %llu lookups of moving entries", (unsigned long long)env.sb.stats().moving_lookups));
}

// the insert among the candidates whose chain under the bound has the wanted shape, with the lfsr advanced by
// rolled-back chains of the trap key until one has
size_t steer(Env& env, const std::vector<kc::EmKey>& candidates, const kc::EmKey& trap,
             const std::function<bool(const kc::Trace&, size_t)>& wanted, const std::string& what) {
  for (int burn = 0; burn < 400; ++burn) {
    env.wait_commands();
    for (size_t i = 0; i < candidates.size(); ++i)
      if (wanted(env.model.trial(kc::cmd_em_insert(candidates[i], 1, false, 0)), i)) return i;
    const auto burned = env.insert(trap, 1);
    env.wait_commands();
    expect(env.receipt_of(burned).want.code == rc::kChainTooLong, "the trap key did not fail with CHAIN_TOO_LONG");
  }
  throw TestFail("no state of the lfsr gave " + what);
}

void cuckoo_bound(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  auto code_of = [&](const CommandPtr& command) {
    env.wait_commands();
    env.run(env.rng.range(0, 20));
    return env.receipt_of(command).want.code;
  };
  auto expect_trace = [&](uint8_t code, uint8_t want_code, bool placed, int displacements, const std::string& what) {
    const kc::Trace& t = env.model.last_trace();
    expect(code == want_code && t.displacements == displacements && (displacements == 0 || t.rolled_back == !placed),
           format("%s: the model answers %u after %d displacements%s, the case needs %u after %d", what.c_str(), code,
                  t.displacements, t.rolled_back ? " rolled back" : "", want_code, displacements));
  };

  // a stash filler, a trap family whose chains never end and escape families: 14 keys of their own
  // with two neighbours in one bucket, whose other buckets have room
  const auto filler = same_crc_keys(random_key(env.rng, false), 77, env.rng);
  const auto trap = same_crc_keys(random_key(env.rng, false), 24, env.rng);
  std::vector<kc::Bucket> used;
  for (const auto* f : {&filler, &trap}) {
    const auto c = kc::em_candidates((*f)[0], env.model.seed_a(), env.model.seed_b());
    used.insert(used.end(), c.begin(), c.end());
  }
  std::vector<std::vector<kc::EmKey>> own, neighbours;
  for (int j = 0; j < 8; ++j) {
    own.push_back(same_crc_keys(random_key(env.rng, false), 24, env.rng));
    const auto c = kc::em_candidates(own.back()[0], env.model.seed_a(), env.model.seed_b());
    used.insert(used.end(), c.begin(), c.end());
    neighbours.push_back(same_crc_keys(key_sharing(env, false, c[env.rng.range(0, 3)], used), 8, env.rng));
    const auto n = kc::em_candidates(neighbours.back()[0], env.model.seed_a(), env.model.seed_b());
    used.insert(used.end(), n.begin(), n.end());
  }
  std::vector<kc::EmKey> pool(trap.begin(), trap.end());
  pool.insert(pool.end(), filler.begin(), filler.begin() + 24);
  for (int j = 0; j < 8; ++j) {
    pool.insert(pool.end(), own[j].begin(), own[j].begin() + 18);
    pool.insert(pool.end(), neighbours[j].begin(), neighbours[j].end());
  }
  moving_lookups(env, pool);

  // bound 0: no chain; the stash fills and a new key without room fails with TABLE_FULL
  set_cuckoo_bound(env, 0);
  for (int i = 0; i < 76; ++i) env.insert(filler[i], env.rng.u32());
  for (int i = 0; i < 16; ++i) env.insert(trap[i], env.rng.u32());
  for (int j = 0; j < 8; ++j) {
    for (const auto& key : neighbours[j]) env.insert(key, env.rng.u32());
    for (int i = 0; i < 14; ++i) env.insert(own[j][i], env.rng.u32());
  }
  env.wait_commands();
  expect(env.model.chain_stats().chains == 0 && stash_entries(env, filler) == 60 && env.model.lfsr() == kc::kLfsrReset,
         "the tables were not filled as planned");
  for (int j = 0; j < 8; ++j)
    for (int i = 0; i < 14; ++i)
      expect(!env.model.locate(own[j][i]).stash, "an escape family overflowed into the stash");
  expect_trace(code_of(env.insert(filler[76], 1)), rc::kTableFull, false, 0, "bound 0, stash full");
  expect_trace(code_of(env.insert(own[0][14], 1)), rc::kTableFull, false, 0, "bound 0, escape key");
  expect_trace(code_of(env.insert(trap[16], 1)), rc::kTableFull, false, 0, "bound 0, trap key");
  env.remove(filler[40]);
  expect_trace(code_of(env.insert(trap[16], 2)), rc::kOk, false, 0, "bound 0, stash entry free");
  expect(env.model.locate(trap[16]).stash && env.model.lfsr() == kc::kLfsrReset, "a chain ran with bound 0");
  env.run(200);

  size_t trap_next = 17;
  size_t filler_next = 41;
  std::vector<size_t> next_own(8, 14);
  for (int bound : {1, 2, 64}) {
    set_cuckoo_bound(env, bound);

    // the trap key rolls back after exactly the bound
    expect_trace(code_of(env.insert(trap[trap_next], 3)), rc::kChainTooLong, false, bound, "trap key");

    // and takes the freed stash entry after the rollback
    env.remove(filler[filler_next++]);
    expect_trace(code_of(env.insert(trap[trap_next], 4)), rc::kOk, false, bound, "trap key, stash entry free");
    expect(env.model.locate(trap[trap_next++]).stash, "the trap key is not in the stash");

    std::vector<kc::EmKey> candidates;
    for (int j = 0; j < 8; ++j) candidates.push_back(own[j][next_own[j]]);

    // placed at the last displacement the bound allows, or after three or more with the largest bound
    const int length = bound == 64 ? 3 : bound;
    auto placed = [&](const kc::Trace& t) {
      return t.chain && !t.rolled_back && (bound == 64 ? t.displacements >= length : t.displacements == bound);
    };
    size_t j = steer(
        env, candidates, trap[trap_next], [&](const kc::Trace& t, size_t) { return placed(t); },
        format("a chain placed after %d displacements", length));
    const uint8_t code = code_of(env.insert(candidates[j], 5));
    expect(code == rc::kOk && placed(env.model.last_trace()),
           format("escape key: the model answers %u after %d displacements, the case needs a placement after %d",
                  code, env.model.last_trace().displacements, length));
    ++next_own[j];
    if (bound == 64) continue;

    // rolled back at the bound although one more displacement would have placed it
    candidates.clear();
    for (int k = 0; k < 8; ++k) candidates.push_back(own[k][next_own[k]]);
    j = steer(
        env, candidates, trap[trap_next],
        [&](const kc::Trace& t, size_t i) {
          if (!t.rolled_back || t.displacements != bound) return false;
          const kc::Trace l = env.model.trial(kc::cmd_em_insert(candidates[i], 1, false, 0), bound + 1);
          return l.chain && !l.rolled_back && l.displacements == bound + 1;
        },
        format("a chain that needs %d displacements", bound + 1));
    expect_trace(code_of(env.insert(candidates[j], 7)), rc::kChainTooLong, false, bound, "escape key one short");
    env.run(100);
  }
  // a 144-bit key in the trap's buckets, which hold 72-bit pairs only, has no eligible victim
  const kc::EmKey lone = forge_crc(random_key(env.rng, true), key_crc(trap[0]));
  expect(same_buckets(lone, trap[0], env.model.seed_a(), env.model.seed_b()), "the forged key has other buckets");
  const uint16_t lfsr = env.model.lfsr();
  expect_trace(code_of(env.insert(lone, 8)), rc::kChainTooLong, false, 0, "144-bit key with no eligible victim");
  env.remove(filler[filler_next++]);
  expect_trace(code_of(env.insert(lone, 9)), rc::kOk, false, 0, "144-bit key with no victim, stash entry free");
  expect(env.model.locate(lone).stash && env.model.lfsr() == lfsr && env.model.last_trace().writes.empty(),
         "a 144-bit key with no eligible victim changed a row");
  env.run(100);

  set_cuckoo_bound(env, 0);
  expect_trace(code_of(env.insert(own[7][next_own[7]], 6)), rc::kTableFull, false, 0, "bound 0 again");
  print_chain_stats(env);
}

// a pause is possible only when some entry of the cursor row can meet a full new bucket; the entries that
// may sit in a bucket are those with it among their old or new candidates
std::string check_pause(Env& env, const std::vector<kc::EmKey>& pool, int way, uint32_t seed, int row) {
  const uint32_t seed_a = env.model.seed_a(), seed_b = env.model.seed_b();
  const uint32_t new_a = way ? seed_a : seed, new_b = way ? seed : seed_b;
  std::map<std::pair<int, int>, int> demand;
  std::vector<std::pair<kc::EmKey, std::array<kc::Bucket, 4>>> movers;
  std::set<std::vector<uint8_t>> seen;
  for (const auto& key : pool) {
    std::vector<uint8_t> id(key.bytes.begin(), key.bytes.end());
    id.push_back(key.wide);
    if (!seen.insert(id).second || !env.model.locate(key).found) continue;
    const auto old_buckets = kc::em_candidates(key, seed_a, seed_b);
    const auto new_buckets = kc::em_candidates(key, new_a, new_b);
    std::set<std::pair<int, int>> buckets;
    for (int b = 2 * way; b < 2 * way + 2; ++b) {
      buckets.insert({old_buckets[b].bank, old_buckets[b].row});
      buckets.insert({new_buckets[b].bank, new_buckets[b].row});
    }
    for (const auto& b : buckets) demand[b] += key.wide ? 2 : 1;
    if (old_buckets[2 * way].row == row) movers.push_back({key, new_buckets});
  }
  for (const auto& [key, buckets] : movers) {
    bool sure = false;
    for (int b = 2 * way; b < 2 * way + 2; ++b) {
      const int others = demand[{buckets[b].bank, buckets[b].row}] - (key.wide ? 2 : 1);
      if (others <= (key.wide ? 1 : 3)) sure = true;
    }
    if (!sure) return "";
  }
  return format("rehash of way %d paused at row %d, though each of its %zu possible entries has a new bucket that "
                "cannot be full",
                way, row, movers.size());
}

// lookups at line rate and a mix of commands while each way is rehashed in turn
void rehash_traffic(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  env.sink.set_ready(0.7);

  std::vector<kc::EmKey> pool;
  for (int i = 0; i < 3600; ++i) pool.push_back(pool_key(env, env.rng.chance(0.3)));
  traffic->keys = pool;
  env.lookups(traffic_source(env, traffic), 1.0);
  std::set<size_t> present;
  for (size_t i = 0; i < 3000; ++i) {
    env.insert(pool[i], env.rng.u32(), env.rng.chance(0.2));
    present.insert(i);
    throttle(env, 16);
  }
  env.wait_commands();
  expect(env.model.em_count() == 3000, "the fill did not place every key");
  env.expect_reg(reg::kStatus, 0, reg::kStatusRehash);
  env.expect_reg(reg::kRehashStatus, 0, reg::kRehashCursor | reg::kRehashPaused);

  for (int way = 0; way < 2; ++way) {
    const uint32_t seed = env.rng.u32();
    const uint16_t cookie = env.next_cookie();
    const uint16_t epoch = env.model.epoch();
    env.sb.on_notice = [&env, &pool, way, seed](const kc::Receipt& notice) {
      if (notice.code != rc::kTableFull) return;
      const std::string error = check_pause(env, pool, way, seed, notice.info);
      if (!error.empty()) throw TestFail(error);
    };
    auto start = env.send(kc::cmd_rehash(way, seed, cookie));
    auto again = env.send(kc::cmd_rehash(way ^ 1, env.rng.u32(), env.next_cookie()));
    env.wait_commands();
    const auto& accepted = env.receipt_of(start).got;
    expect(accepted.code == rc::kOk && accepted.info == 0 && accepted.epoch == epoch,
           format("REHASH answered code %u epoch %u info %u", accepted.code, accepted.epoch, accepted.info));
    expect(env.receipt_of(again).got.code == rc::kBadCommand, "a REHASH while a rehash runs was not refused");
    env.expect_reg(reg::kStatus, reg::kStatusRehash, reg::kStatusRehash);
    const uint32_t status = rehash_status(env);
    expect(((status & reg::kRehashWayB) != 0) == (way == 1) && !(status & reg::kRehashPaused),
           format("REHASH_STATUS 0x%08x while way %d is rehashed", status, way));

    // commands until the end notice, with gaps so that rows can run
    size_t sent = 0;
    while (!env.sb.find_notice(cookie, rc::kOk)) {
      expect(sent < 20000, "the rehash did not end");
      const size_t i = env.rng.range(0, pool.size() - 1);
      const int choice = env.rng.range(0, 99);
      if (choice < 40) {
        env.insert(pool[i], env.rng.u32(), env.rng.chance(0.2));
        present.insert(i);
      } else if (choice < 75 && !present.empty()) {
        auto it = present.begin();
        std::advance(it, env.rng.range(0, present.size() - 1));
        env.remove(pool[*it]);
        present.erase(it);
      } else {
        env.remove(pool[i]);
        present.erase(i);
      }
      ++sent;
      throttle(env, env.rng.range(0, 3));
      env.run(env.rng.range(0, 120));
    }
    env.wait_commands();
    expect(sent > 20, format("only %zu commands overlapped the rehash of way %d", sent, way));
    env.expect_reg(reg::kStatus, 0, reg::kStatusRehash);
    env.expect_reg(reg::kRehashStatus, 0, reg::kRehashCursor | reg::kRehashPaused);
    env.expect_reg(way ? reg::kEmSeedB : reg::kEmSeedA, seed);
    env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);
    std::vector<int> rows;
    for (const auto& n : env.sb.notices())
      if (n.receipt.cookie == cookie && n.receipt.code == rc::kTableFull) rows.push_back(n.receipt.info);
    std::printf("way %d: %zu commands during the rehash, %zu pauses", way, sent, rows.size());
    for (size_t k = 0; k < rows.size() && k < 12; ++k) std::printf(" %d", rows[k]);
    std::printf("\n");
  }
  env.sb.on_notice = nullptr;
  env.run(200);
  expect(env.sb.stats().em_hits > 20000, "too few lookups hit");
  expect(env.sb.stats().em_misses > 2000, "too few lookups missed");
}

void lpm_basic(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  const uint16_t a = 7, b = 0xabc, c = 0;
  t->vrfs = {a, b, c, 0x800 | a, 0x123};
  std::vector<kc::Route> routes = {
      make_route(false, a, 0, 0, 0x100),
      make_route(false, a, 8, 0x0a000000, 0x108),
      make_route(false, a, 16, 0x0a010000, 0x116),
      make_route(false, a, 24, 0x0a010200, 0x124),
      make_route(false, a, 32, 0x0a010203, 0x132),
      make_route(false, a, 32, 0x0a010204, 0x133),
      make_route(false, a, 32, 0xffffffff, 0x134),
      make_route(true, a, 0, 0, 0x200),
      make_route(true, a, 32, 0x20010db800000000ull, 0x232),
      make_route(true, a, 48, 0x20010db800010000ull, 0x248),
      make_route(true, a, 64, 0x20010db800010002ull, 0x264),
      make_route(true, a, 64, 0x20010db800010003ull, 0x265),
      make_route(true, a, 64, 0, 0x266),
      make_route(false, b, 32, 0x0a010203, 0x332),
      make_route(true, b, 64, 0x20010db800010002ull, 0x364),
      make_route(false, c, 0, 0, 0x400),
      make_route(false, 0x800 | a, 24, 0x0a010200, 0x524),
  };
  t->routes = routes;
  for (const auto& r : routes) lpm_insert(env, r);
  env.wait_commands();
  env.run(1500);

  // next-hop changes, the default included, and deletes that fall back to shorter routes
  routes[0].nexthop = 0x101;
  lpm_insert(env, routes[0]);
  lpm_delete(env, routes[2]);
  lpm_delete(env, routes[7]);
  lpm_insert(env, make_route(false, b, 0, 0, 0x300));
  routes[4].nexthop = 0x1ff;
  lpm_insert(env, routes[4]);
  env.wait_commands();
  env.run(400);

  // refusals that the model predicts
  lpm_delete(env, routes[2]);
  lpm_delete(env, make_route(false, a, 31, 0x0a010202, 0));
  lpm_insert(env, make_route(false, a, 33, 0x0a010203, 1));
  lpm_insert(env, make_route(true, a, 65, 0, 1));
  lpm_insert(env, make_route(false, a, 127, 0, 1));
  lpm_insert(env, routes[5]);
  env.wait_commands();
  env.run(200);

  // the defaults go and come back, back to back with lookups of them
  for (int round = 0; round < 4; ++round) {
    lpm_delete(env, routes[0]);
    lpm_delete(env, make_route(false, b, 0, 0, 0));
    routes[0].nexthop = static_cast<uint16_t>(0x600 + round);
    lpm_insert(env, routes[0]);
    lpm_insert(env, make_route(false, b, 0, 0, static_cast<uint16_t>(0x700 + round)));
    lpm_insert(env, routes[2]);
    lpm_delete(env, routes[2]);
  }
  env.wait_commands();
  env.run(400);

  expect_quiet_tables(env);
  expect(count_code(env, rc::kNotFound) >= 2 && count_code(env, rc::kUnsupportedMask) >= 3,
         "NOT_FOUND and UNSUPPORTED_MASK receipts missing");
  expect(counts.lpm_hit > 2000 && counts.lpm_miss > 50 && counts.lpm_default > 150,
         format("lookups did not spread: %llu hits, %llu misses, %llu default hits", (unsigned long long)counts.lpm_hit,
                (unsigned long long)counts.lpm_miss, (unsigned long long)counts.lpm_default));
}

// random insert, modify and delete mixes of nested routes over many vrfs
void lpm_random(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  env.cmd.set_timing(0.4, 6, 0.2, 3);
  env.sink.set_ready(0.7);
  RouteGen gen;
  gen.vrfs = {0, 1, 2, 0xfff};
  while (gen.vrfs.size() < 48) gen.vrfs.push_back(static_cast<uint16_t>(env.rng.range(3, 0xffe)));
  t->vrfs = gen.vrfs;
  gen.default_share = 0.06;
  gen.nest_share = 0.3;

  std::vector<kc::Route> present;
  for (int n = 0; n < 1500; ++n) {
    const int choice = env.rng.range(0, 99);
    if ((choice < 55 && present.size() < 300) || present.size() < 20) {
      kc::Route r = gen.make(env.rng, present);
      auto same = std::find_if(present.begin(), present.end(), [&](const kc::Route& o) { return same_route(o, r); });
      if (same == present.end()) present.push_back(r);
      t->routes.push_back(r);
      lpm_insert(env, r);
    } else if (choice < 70) {
      kc::Route& r = present[env.rng.range(0, present.size() - 1)];
      r.nexthop = static_cast<uint16_t>(env.rng.u32());
      lpm_insert(env, r);
    } else if (choice < 95) {
      const size_t i = env.rng.range(0, present.size() - 1);
      lpm_delete(env, present[i]);
      present.erase(present.begin() + i);
    } else {
      lpm_delete(env, gen.make(env.rng, t->routes));
    }
    if (t->routes.size() > 600) t->routes.erase(t->routes.begin(), t->routes.begin() + 100);
    if (env.rng.chance(0.05)) env.run(env.rng.range(1, 200));
    throttle(env, env.rng.range(1, 24));
  }
  env.wait_commands();
  env.run(300);
  expect_quiet_tables(env);
  expect(count_code(env, rc::kOk) > 1000, "too few route commands succeeded");
  expect(counts.lpm_hit > 20000 && counts.lpm_default > 200, "too few lookups hit routes or defaults");
}

// routes crowd into one region while lookups hit it in every cycle, so its buckets split under traffic
void lpm_split_traffic(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  const uint16_t vrf = 3;
  t->vrfs = {vrf};
  t->random_share = 0.02;
  const kc::Route v4_region = make_route(false, vrf, 16, 0x0a010000, 0x10);
  const kc::Route v6_region = make_route(true, vrf, 48, 0x20010db800010000ull, 0x20);
  t->routes = {v4_region, v6_region};
  lpm_insert(env, v4_region);
  lpm_insert(env, v6_region);
  lpm_insert(env, make_route(false, vrf, 0, 0, 0x30));

  std::vector<kc::Route> inside;
  for (int n = 0; n < 900; ++n) {
    const bool ipv6 = n % 3 == 2;
    const kc::Route& region = ipv6 ? v6_region : v4_region;
    const int length = ipv6 ? env.rng.range(49, 64) : env.rng.range(17, 32);
    kc::Route r = make_route(ipv6, vrf, length, address_in(region, env.rng), static_cast<uint16_t>(env.rng.u32()));
    if (!inside.empty() && env.rng.chance(0.3)) {
      const kc::Route& parent = inside[env.rng.range(0, inside.size() - 1)];
      const int width = parent.ipv6 ? 64 : 32;
      if (parent.length < width) r = make_route(parent.ipv6, vrf, env.rng.range(parent.length + 1, width),
                                                address_in(parent, env.rng), static_cast<uint16_t>(env.rng.u32()));
    }
    inside.push_back(r);
    t->routes.push_back(r);
    lpm_insert(env, r);
    throttle(env, 8);
  }
  env.wait_commands();
  env.run(500);

  // and back out, half of them
  for (size_t i = 0; i < inside.size(); i += 2) {
    lpm_delete(env, inside[i]);
    throttle(env, 8);
  }
  env.wait_commands();
  env.run(300);
  expect_quiet_tables(env);
  expect(counts.lpm_hit > 20000, "too few lookups hit the region");
}

// the ipv4/ipv6 split moves both ways under traffic of both families
void lpm_set_split(Env& env) {
  env.start();
  ResultCounts counts;
  SplitRoutes routes(env, counts, 0x200, 5);
  std::vector<CommandPtr> splits;
  for (int row : {1024, 5500, 6144, 4000, 2500, 3000}) splits.push_back(routes.move(row));
  // at 6,144 every row holds IPv4 buckets, so the live IPv6 buckets have nowhere to go and the move is refused
  const auto& u = env.model.unpredicted();
  expect(u.lpm_table_full == 0 && u.txn_too_large == 0 && u.split_full == 1,
         format("refusals: lpm TABLE_FULL %llu, TXN_TOO_LARGE %llu, SET_SPLIT TABLE_FULL %llu (one expected)",
                (unsigned long long)u.lpm_table_full, (unsigned long long)u.txn_too_large,
                (unsigned long long)u.split_full));
  const int rows[] = {1024, 5500, 6144, 4000, 2500, 3000};
  for (size_t i = 0; i < splits.size(); ++i) {
    const uint8_t code = env.receipt_of(splits[i]).got.code;
    expect(code == (rows[i] == 6144 ? rc::kTableFull : rc::kOk),
           format("SET_SPLIT %d answered code %u", rows[i], code));
  }
  expect(env.model.split() == 3000, "the model did not follow the split");
  expect(counts.lpm_hit > 10000, "too few lookups hit routes");
}

// groups of one width each, cut from the 32 banks in equal runs
std::vector<kc::AclGroupCfg> make_groups(Env& env, int count, bool first_wide) {
  std::vector<kc::AclGroupCfg> groups;
  const int banks = 32 / count;
  for (int g = 0; g < count; ++g) {
    kc::AclGroupCfg cfg;
    cfg.group = g;
    cfg.wide = (g % 2 == 1) != first_wide;
    cfg.mask = random_acl_mask(env.rng, cfg.wide, env.rng.range(3, 10), g % 3 == 0);
    cfg.bank_mask = static_cast<uint32_t>(((1ull << banks) - 1) << (banks * g));
    cfg.seed = env.rng.u32();
    groups.push_back(cfg);
  }
  return groups;
}

void send_groups(Env& env, const std::vector<kc::AclGroupCfg>& groups) {
  for (const auto& g : groups) {
    auto command = env.send(kc::cmd_acl_group(g, env.next_cookie()));
    (void)command;
  }
  env.wait_commands();
  for (auto it = env.sb.receipts().rbegin(); it != env.sb.receipts().rend() && it->got.opcode == op::kAclGroup; ++it)
    expect(it->got.code == rc::kOk, "ACL_GROUP on an empty table was refused");
}

void acl_groups(Env& env) {
  uint64_t ties = 0, overflow_rules = 0, hits = 0;
  for (int count : {1, 2, 4, 8, 16}) {
    env.start();
    ResultCounts counts;
    auto t = table_setup(env, counts);
    t->route_share = 0.0;
    t->probe_share = 1.0;
    const auto groups = make_groups(env, count, count == 2 || count == 8);
    send_groups(env, groups);

    // rules per probe in its group, equal priorities among them, and overflow rules on top or below
    uint16_t next_id = static_cast<uint16_t>(env.rng.range(1, 1000));
    std::vector<kc::AclRule> rules;
    for (const auto& g : groups) {
      for (int n = 0; n < 24; ++n) {
        AclProbe probe{random_pv(env.rng), g.wide};
        t->probes.push_back(probe);
        const kc::Bits key = probe_key(env, probe.pv, g.wide);
        const int in_bank = env.rng.range(1, 3);
        const uint16_t priority = static_cast<uint16_t>(env.rng.range(1, 4) * 100);
        for (int k = 0; k < in_bank; ++k) {
          next_id = static_cast<uint16_t>(next_id + env.rng.range(1, 5));
          rules.push_back(rule_for(key, g.mask, g.wide, priority, next_id, random_action(env.rng)));
        }
        if (in_bank > 1) ++ties;
        if (env.rng.chance(0.25)) {
          const kc::Bits mask = random_acl_mask(env.rng, g.wide, env.rng.range(1, 6), env.rng.chance(0.5));
          next_id = static_cast<uint16_t>(next_id + 1);
          const uint16_t around = static_cast<uint16_t>(priority + (env.rng.chance(0.5) ? 50 : -50));
          rules.push_back(rule_for(key, mask, g.wide, env.rng.chance(0.2) ? priority : around, next_id,
                                   random_action(env.rng)));
          ++overflow_rules;
        }
        // a near miss
        AclProbe other = probe;
        other.pv.bytes[env.rng.range(kAclFirstByte, kAclFirstByte + (g.wide ? 37 : 17))] ^= 1;
        t->probes.push_back(other);
      }
    }
    for (size_t i = rules.size(); i > 1; --i) std::swap(rules[i - 1], rules[env.rng.range(0, i - 1)]);
    for (const auto& r : rules) {
      acl_insert(env, r);
      throttle(env, 16);
    }
    env.wait_commands();
    env.run(1500);
    for (size_t i = 0; i < rules.size(); i += 3) {
      acl_delete(env, rules[i]);
      throttle(env, 16);
    }
    env.wait_commands();
    env.run(800);
    expect_quiet_tables(env);
    hits += counts.acl_hit;
    expect(counts.acl_hit > 500 && counts.acl_miss > 50,
           format("%d groups: %llu acl hits and %llu misses", count, (unsigned long long)counts.acl_hit,
                  (unsigned long long)counts.acl_miss));
    env.sb.on_result = nullptr;
  }
  expect(ties > 20 && overflow_rules > 20, "too few ties or overflow rules were built");
  (void)hits;
}

void acl_random(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  t->route_share = 0.1;
  t->probe_share = 0.9;
  env.cmd.set_timing(0.3, 6, 0.2, 3);
  env.sink.set_ready(0.7);
  const auto groups = make_groups(env, 4, false);
  send_groups(env, groups);
  std::vector<kc::AclRule> present;
  uint16_t next_id = 1;
  int moves = 0;
  for (int n = 0; n < 900; ++n) {
    const int choice = env.rng.range(0, 99);
    if (choice < 50 || present.size() < 10) {
      const auto& g = groups[env.rng.range(0, groups.size() - 1)];
      AclProbe probe{random_pv(env.rng), g.wide};
      if (!t->probes.empty() && env.rng.chance(0.3)) {
        probe = t->probes[env.rng.range(0, t->probes.size() - 1)];
        probe.wide = g.wide;
      }
      t->probes.push_back(probe);
      const kc::Bits mask =
          env.rng.chance(0.85) ? g.mask : random_acl_mask(env.rng, g.wide, env.rng.range(1, 5), env.rng.chance(0.5));
      present.push_back(rule_for(probe_key(env, probe.pv, g.wide), mask, g.wide,
                                 static_cast<uint16_t>(env.rng.range(0, 7) * 16), next_id++, random_action(env.rng)));
      acl_insert(env, present.back());
    } else if (choice < 65) {
      kc::AclRule& r = present[env.rng.range(0, present.size() - 1)];
      r.action = random_action(env.rng);
      acl_insert(env, r);
    } else if (choice < 75) {
      // the rule leaves one epoch and comes back with another priority in the next
      kc::AclRule& r = present[env.rng.range(0, present.size() - 1)];
      acl_delete(env, r);
      r.priority = static_cast<uint16_t>(r.priority + 8);
      acl_insert(env, r);
      ++moves;
    } else if (choice < 97) {
      const size_t i = env.rng.range(0, present.size() - 1);
      acl_delete(env, present[i]);
      present.erase(present.begin() + i);
    } else {
      kc::AclRule r = present[env.rng.range(0, present.size() - 1)];
      r.rule_id = next_id++;
      acl_delete(env, r);
    }
    if (t->probes.size() > 400) t->probes.erase(t->probes.begin(), t->probes.begin() + 50);
    throttle(env, env.rng.range(1, 16));
  }
  env.wait_commands();
  env.run(400);
  expect_quiet_tables(env);
  expect(moves > 50 && count_code(env, rc::kNotFound) > 5, "too few moves or absent deletes");
  expect(counts.acl_hit > 10000, "too few lookups hit rules");
}

// flows that carry an em key, an address and an acl key in one parse vector
std::vector<Flow> make_flows(Env& env, int count, const std::vector<uint16_t>& vrfs) {
  std::vector<Flow> flows;
  for (int i = 0; i < count; ++i) {
    Flow f;
    f.pv = random_pv(env.rng);
    f.vrf = vrfs[env.rng.range(0, vrfs.size() - 1)];
    f.v4 = env.rng.u32();
    f.v6 = env.rng.u64();
    // the v6 address starts with the v4 one, so both families come from one vector
    f.v6 = (f.v4 << 32) | (f.v6 & 0xffffffffull);
    put_route_bytes(f.pv, f.vrf, f.v6, true);
    flows.push_back(f);
  }
  return flows;
}

kc::EmKey flow_key(Env& env, const Flow& f) { return key_from_pv(env.sb.profile(kMerge), f.pv); }

struct FlowCommands {
  std::vector<kc::Route> routes;
  std::vector<kc::AclRule> rules;
  std::vector<kc::EmKey> keys;
  uint16_t next_id = 1;
};

// one random change aimed at a flow: em, lpm or acl, insert, modify or delete
std::vector<uint64_t> flow_change(Env& env, const Flow& f, FlowCommands& state,
                                  const std::vector<kc::AclGroupCfg>& groups) {
  const int table = env.rng.range(0, 2);
  const uint16_t cookie = env.next_cookie();
  if (table == 0) {
    const kc::EmKey key = flow_key(env, f);
    if (env.rng.chance(0.3)) return kc::cmd_em_delete(key, cookie);
    state.keys.push_back(key);
    return kc::cmd_em_insert(key, env.rng.u32() & 0xffffff, env.rng.chance(0.2), cookie);
  }
  if (table == 1) {
    const bool ipv6 = env.rng.chance(0.4);
    static const int lengths4[] = {0, 8, 16, 24, 32};
    static const int lengths6[] = {0, 16, 32, 48, 64};
    const int length = ipv6 ? env.rng.pick(lengths6, 5) : env.rng.pick(lengths4, 5);
    kc::Route r = make_route(ipv6, f.vrf, length, ipv6 ? f.v6 : f.v4, static_cast<uint16_t>(env.rng.u32()));
    state.routes.push_back(r);
    if (env.rng.chance(0.3)) return kc::cmd_lpm_delete(r, cookie);
    return kc::cmd_lpm_insert(r, cookie);
  }
  const auto& g = groups[env.rng.range(0, groups.size() - 1)];
  if (!state.rules.empty() && env.rng.chance(0.3)) {
    const kc::AclRule r = state.rules[env.rng.range(0, state.rules.size() - 1)];
    return kc::cmd_acl_delete(r, cookie);
  }
  kc::AclRule r = rule_for(probe_key(env, f.pv, g.wide), g.mask, g.wide, static_cast<uint16_t>(env.rng.range(1, 9)),
                           state.next_id++, random_action(env.rng));
  state.rules.push_back(r);
  return kc::cmd_acl_insert(r, cookie);
}

void txn_multi(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  const auto groups = make_groups(env, 2, false);
  send_groups(env, groups);
  t->vrfs.clear();
  for (uint16_t v = 0; v < 16; ++v) t->vrfs.push_back(static_cast<uint16_t>(0x100 + 3 * v));
  t->flows = make_flows(env, 48, t->vrfs);
  t->route_share = 0.0;
  t->flow_share = 1.0;
  t->random_share = 0.05;
  FlowCommands state;
  std::vector<CommandPtr> commits;
  for (int txn = 0; txn < 60; ++txn) {
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    const int commands = env.rng.range(1, 14);
    for (int n = 0; n < commands; ++n)
      env.send(flow_change(env, t->flows[env.rng.range(0, t->flows.size() - 1)], state, groups));
    // a transaction that only repeats the last change commits nothing more
    commits.push_back(env.send(kc::cmd_commit(env.next_cookie())));
    throttle(env, env.rng.range(2, 30));
    if (env.rng.chance(0.2)) env.run(env.rng.range(1, 100));
  }
  env.wait_commands();
  env.run(300);
  expect_quiet_tables(env);
  size_t committed = 0;
  for (const auto& c : commits) committed += env.receipt_of(c).got.code == rc::kOk;
  expect(committed > 20, format("only %zu of 60 transactions committed", committed));
  expect(counts.lpm_hit > 2000 && counts.acl_hit > 2000 && counts.em_hit > 2000,
         format("lookups did not hit every table: em %llu, lpm %llu, acl %llu", (unsigned long long)counts.em_hit,
                (unsigned long long)counts.lpm_hit, (unsigned long long)counts.acl_hit));
}

// keys whose candidate rows differ from every other key's, so that each insert logs one row of its own
std::vector<kc::EmKey> distinct_row_keys(Env& env, int count) {
  std::set<int> rows;
  std::vector<kc::EmKey> keys;
  while (static_cast<int>(keys.size()) < count) {
    const kc::EmKey key = random_key(env.rng, false);
    const auto c = kc::em_candidates(key, env.model.seed_a(), env.model.seed_b());
    bool clash = false;
    for (const auto& b : c) clash = clash || rows.count(b.bank * 1024 + b.row);
    if (clash) continue;
    for (const auto& b : c) rows.insert(b.bank * 1024 + b.row);
    keys.push_back(key);
  }
  return keys;
}

void txn_abort(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  const auto groups = make_groups(env, 2, true);
  send_groups(env, groups);
  t->vrfs = {9, 10, 11, 12, 13, 14, 15, 16};
  t->flows = make_flows(env, 16, t->vrfs);
  t->route_share = 0.0;
  t->flow_share = 1.0;
  FlowCommands state;
  auto changes = [&](int n) {
    for (int i = 0; i < n; ++i) env.send(flow_change(env, t->flows[env.rng.range(0, t->flows.size() - 1)], state, groups));
  };

  // committed base
  env.send(kc::cmd_begin(false, env.next_cookie()));
  changes(12);
  env.send(kc::cmd_commit(env.next_cookie()));
  env.wait_commands();
  env.run(200);

  // abort, with lookups of every table in flight
  for (int round = 0; round < 6; ++round) {
    env.send(kc::cmd_begin(round & 1, env.next_cookie()));
    changes(env.rng.range(1, 10));
    env.send(kc::cmd_abort(env.next_cookie()));
    env.run(env.rng.range(0, 60));
  }
  env.wait_commands();

  // all-or-nothing with a failed command aborts at commit; without the flag the rest commits
  for (int all_or_nothing = 1; all_or_nothing >= 0; --all_or_nothing) {
    env.send(kc::cmd_begin(all_or_nothing, env.next_cookie()));
    changes(4);
    lpm_delete(env, make_route(false, 9, 30, 0xc0a80100, 0));
    changes(4);
    env.send(kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    env.run(100);
  }

  // entries added by the open transaction, rewritten and deleted again before its commit
  for (int all_or_nothing = 0; all_or_nothing < 2; ++all_or_nothing) {
    const Flow& f = t->flows[all_or_nothing];
    const Flow& g = t->flows[2 + all_or_nothing];
    const kc::EmKey key = flow_key(env, f), other = flow_key(env, g);
    kc::Route route = make_route(false, f.vrf, 28, f.v4, 0x31);
    kc::Route gone = make_route(true, g.vrf, 56, g.v6, 0x32);
    kc::AclRule rule = rule_for(probe_key(env, f.pv, groups[0].wide), groups[0].mask, groups[0].wide, 40, 900,
                                kc::acl_action(kc::kRedirect, true, 7, 0x4242));
    env.send(kc::cmd_begin(all_or_nothing, env.next_cookie()));
    if (env.model.locate(key).found) env.remove(key);
    env.insert(key, 0x111111);
    env.insert(key, 0x222222, true);
    env.insert(other, 0x333333);
    env.remove(other);
    lpm_insert(env, route);
    route.nexthop = 0x41;
    lpm_insert(env, route);
    lpm_insert(env, gone);
    lpm_delete(env, gone);
    acl_insert(env, rule);
    rule.priority = 45;
    rule.action = kc::acl_action(kc::kTrapCpu, false, 3, 0);
    acl_insert(env, rule);
    env.send(kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    env.run(150);
    acl_delete(env, rule);
    lpm_delete(env, route);
    env.wait_commands();
  }

  // transaction commands out of place
  auto begin = env.send(kc::cmd_begin(false, env.next_cookie()));
  auto nested = env.send(kc::cmd_begin(true, env.next_cookie()));
  changes(2);
  env.send(kc::cmd_commit(env.next_cookie()));
  auto lone_commit = env.send(kc::cmd_commit(env.next_cookie()));
  auto lone_abort = env.send(kc::cmd_abort(env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(begin).got.code == rc::kOk && env.receipt_of(nested).got.code == rc::kBadCommand &&
             env.receipt_of(lone_commit).got.code == rc::kBadCommand &&
             env.receipt_of(lone_abort).got.code == rc::kBadCommand,
         "BEGIN inside a transaction, or COMMIT or ABORT outside one, was not refused");

  // log overflow with em inserts of one row each, then the same all-or-nothing
  const auto keys = distinct_row_keys(env, 560);
  t->flows.clear();
  t->flow_share = 0.0;
  t->route_share = 0.0;
  t->random_share = 1.0;
  env.lookups(
      [&env, keys](Rng& rng, Lookup& out) {
        out = lookup_for(kNarrow, env.sb.profile(kNarrow), keys[rng.range(0, keys.size() - 1)], rng);
        return true;
      },
      1.0);
  const size_t refused_before = count_code(env, rc::kTxnTooLarge);
  for (int all_or_nothing = 0; all_or_nothing < 2; ++all_or_nothing) {
    env.send(kc::cmd_begin(all_or_nothing, env.next_cookie()));
    for (int i = 0; i < 280; ++i) {
      env.insert(keys[all_or_nothing * 280 + i], env.rng.u32());
      throttle(env, 40);
    }
    env.send(kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    env.run(200);
  }
  expect(count_code(env, rc::kTxnTooLarge) - refused_before == 48,
         format("%zu TXN_TOO_LARGE receipts for two transactions of 280 one-row inserts into a 256-row log",
                count_code(env, rc::kTxnTooLarge) - refused_before));
  expect(env.model.em_count() >= 256, "the log-bound transaction did not commit");
}

// every precedence of the merge: em beside lpm, deny, redirect beside a default, trap, copy, an em error
void resolve_merge(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  const auto groups = make_groups(env, 2, false);
  send_groups(env, groups);
  for (uint16_t v = 11; v < 43; ++v) t->vrfs.push_back(v);
  t->flows = make_flows(env, 160, t->vrfs);
  t->route_share = 0.0;
  t->flow_share = 1.0;
  t->random_share = 0.05;
  lpm_insert(env, make_route(false, 11, 0, 0, 0xd0));
  lpm_insert(env, make_route(true, 11, 0, 0, 0xd6));
  uint16_t next_id = 1;
  for (size_t i = 0; i < t->flows.size(); ++i) {
    const Flow& f = t->flows[i];
    if (env.rng.chance(0.5)) env.insert(flow_key(env, f), env.rng.u32());
    const int route = env.rng.range(0, 3);
    if (route >= 2) {
      const bool ipv6 = route == 3;
      lpm_insert(env, make_route(ipv6, f.vrf, ipv6 ? env.rng.range(1, 64) : env.rng.range(1, 32), ipv6 ? f.v6 : f.v4,
                                 static_cast<uint16_t>(env.rng.u32())));
    }
    if (env.rng.chance(0.7)) {
      const auto& g = groups[env.rng.range(0, 1)];
      const uint32_t action = kc::acl_action(static_cast<int>(i % 4), env.rng.chance(0.4), env.rng.range(0, 31),
                                             static_cast<uint16_t>(env.rng.u32()));
      acl_insert(env, rule_for(probe_key(env, f.pv, g.wide), g.mask, g.wide, 5, next_id++, action));
    }
    throttle(env, 16);
  }
  env.wait_commands();
  env.run(2000);

  // an uncorrectable em slot under a flow that also has a route and a rule
  const Flow& hurt = t->flows[0];
  lpm_insert(env, make_route(false, hurt.vrf, 32, hurt.v4, 0xee));
  lpm_insert(env, make_route(true, hurt.vrf, 64, hurt.v6, 0xef));
  env.wait_commands();
  const kc::EmKey key = flow_key(env, hurt);
  if (env.model.locate(key).found) {
    env.remove(key);
    env.wait_commands();
  }
  arm(env, 0, true, 3, 40);
  env.insert(key, 0x5a5a5a);
  env.wait_commands();
  t->flows.resize(4);
  env.run(1500);

  expect(counts.decision[kc::kForward] > 100 && counts.decision[kc::kDrop] > 100 && counts.decision[kc::kTrap] > 100,
         "a decision value was never seen");
  for (int source : {kc::kFwdNone, kc::kFwdEm, kc::kFwdVrfDefault, kc::kFwdAclRedirect})
    expect(counts.fwd[source] > 20, format("fwd_source %d seen only %llu times", source,
                                           (unsigned long long)counts.fwd[source]));
  expect(counts.fwd[kc::kFwdLpmRoute] + counts.fwd[kc::kFwdL2Default] + counts.fwd[kc::kFwdL1Default] > 100,
         "routes never forwarded");
  expect(counts.copy > 50 && counts.em_err > 50, "copy_cpu or em_err never seen");
}

// 10,000 route inserts and deletes with lookups in 75% of cycles, against the update-rate target
void lpm_update_rate(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts, 0.75);
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  env.set_watchdog(20000);
  RouteGen gen;
  for (int i = 0; i < 64; ++i) gen.vrfs.push_back(static_cast<uint16_t>(env.rng.range(0, 0xfff)));
  gen.ipv6_share = 0.25;
  t->vrfs = gen.vrfs;
  t->random_share = 0.2;

  // every command adds a route that is not held or deletes one that is, so each one changes the table
  std::vector<kc::Route> present;
  std::set<std::tuple<bool, uint16_t, int, uint64_t>> held;
  auto key_of = [](const kc::Route& r) { return std::make_tuple(r.ipv6, r.vrf, r.length, r.address); };
  std::vector<CommandPtr> commands;
  int inserts = 0;
  const uint64_t start = env.cycle();
  const uint64_t accepted_before = env.pv.accepted_count();
  // the target is 10,000 commands in 4,000,000 cycles; a shorter run is held to the same rate
  const long total = plusarg_long("commands", 10000);
  const uint64_t target = static_cast<uint64_t>(total) * 400;
  const size_t prefill = static_cast<size_t>(std::min<long>(2000, total / 5));
  for (long n = 0; n < total; ++n) {
    if (present.size() < prefill || env.rng.chance(0.45)) {
      kc::Route r = gen.make(env.rng, present);
      while (held.count(key_of(r))) r = gen.make(env.rng, present);
      held.insert(key_of(r));
      present.push_back(r);
      if (t->routes.size() < 4000) t->routes.push_back(r);
      commands.push_back(lpm_insert(env, r));
      ++inserts;
    } else {
      const size_t i = env.rng.range(0, present.size() - 1);
      commands.push_back(lpm_delete(env, present[i]));
      held.erase(key_of(present[i]));
      present[i] = present.back();
      present.pop_back();
    }
    throttle(env, 48);
    // a refusal already decides the run, so it ends there rather than at the runner's time-out
    if (env.model.unpredicted().lpm_table_full > 0) expect_quiet_tables(env);
  }
  env.wait_commands(8000000);
  const uint64_t cycles = env.cycle() - start;
  const double load = double(env.pv.accepted_count() - accepted_before) / cycles;
  size_t done = 0;
  for (const auto& c : commands) done += env.receipt_of(c).got.code == rc::kOk;
  std::printf("lpm_update_rate: %zu route commands (%d inserts, %zu deletes), %zu answered OK, in %llu cycles "
              "(target %llu) with lookups accepted in %.1f%% of cycles\n",
              commands.size(), inserts, commands.size() - inserts, done, (unsigned long long)cycles,
              (unsigned long long)target, 100.0 * load);
  expect_quiet_tables(env);
  expect(done == commands.size(), format("%zu of %zu route commands answered OK", done, commands.size()));
  expect(load >= 0.745, format("lookups were accepted in %.1f%% of cycles, below 75%%", 100.0 * load));
  expect(cycles <= target, format("%ld route commands took %llu cycles, the target is %llu", total,
                                  (unsigned long long)cycles, (unsigned long long)target));
  expect(counts.lpm_hit > static_cast<uint64_t>(10 * total), "too few lookups hit routes");
}

}  // namespace

void finish(Env& env) {
  const auto& u = env.model.unpredicted();
  if (u.lpm_table_full + u.txn_too_large + u.split_full + u.em_failed > 0)
    std::printf("refusals taken from receipts: lpm TABLE_FULL %llu, SET_SPLIT TABLE_FULL %llu, TXN_TOO_LARGE %llu, "
                "em insert failures %llu\n",
                (unsigned long long)u.lpm_table_full, (unsigned long long)u.split_full,
                (unsigned long long)u.txn_too_large, (unsigned long long)u.em_failed);
  env.sb.on_result = nullptr;
  env.on_cycle = nullptr;
  env.sink.hold(false);
  env.quiesce();
  env.run(40);
  env.expect_reg(reg::kEpoch, env.model.epoch(), 0xffff);
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);
  env.expect_reg(reg::kStatus, reg::kStatusInitDone | reg::kStatusCmdEmpty,
                 reg::kStatusInitDone | reg::kStatusBusy | reg::kStatusCmdEmpty | reg::kStatusRcptFull);
}

std::vector<TestCase>& registered_cases() {
  static std::vector<TestCase> cases;
  return cases;
}

TestRegistrar::TestRegistrar(std::initializer_list<TestCase> cases) {
  registered_cases().insert(registered_cases().end(), cases.begin(), cases.end());
}

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = [] {
    std::vector<TestCase> all = {
      {"em_basic", em_basic, 200000},
      {"em_random", em_random, 400000},
      {"commit_in_flight", commit_in_flight, 200000},
      {"profile_rewrite", profile_rewrite, 200000},
      {"hot_flow_same_row", hot_flow_same_row, 200000},
      {"settle_same_row", settle_same_row, 200000},
      {"empty_after_commit", empty_after_commit, 200000},
      {"reset_mid_traffic", reset_mid_traffic, 200000},
      {"init_sweep_line_rate", init_sweep_line_rate, 100000},
      {"ecc_inject", ecc_inject, 200000},
      {"malformed", malformed, 200000},
      {"rcpt_backpressure", rcpt_backpressure, 200000},
      {"counters", counters, 200000},
      {"stash_overflow", stash_overflow, 200000},
      {"cuckoo_moves", cuckoo_moves, 400000},
      {"cuckoo_bound", cuckoo_bound, 200000},
      {"rehash_traffic", rehash_traffic, 2000000},
      {"lpm_basic", lpm_basic, 200000},
      {"lpm_random", lpm_random, 600000},
      {"lpm_split_traffic", lpm_split_traffic, 400000},
      {"lpm_set_split", lpm_set_split, 400000},
      {"acl_groups", acl_groups, 600000},
      {"acl_random", acl_random, 600000},
      {"txn_multi", txn_multi, 400000},
      {"txn_abort", txn_abort, 400000},
      {"resolve_merge", resolve_merge, 400000},
      {"lpm_update_rate", lpm_update_rate, 4500000},
    };
    all.insert(all.end(), registered_cases().begin(), registered_cases().end());
    return all;
  }();
  return cases;
}

}  // namespace tb
