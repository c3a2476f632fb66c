#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_maint_model.h"
#include "tb_tests.h"

namespace tb {
namespace {

using maint::AuditResult;

constexpr uint16_t kAgingCtrl = KC_REG_AGING_CTRL;
constexpr uint16_t kAgingInterval = KC_REG_AGING_INTERVAL;
constexpr uint16_t kAgingStatus = KC_REG_AGING_STATUS;
constexpr uint16_t kHitWinAddr = KC_REG_HIT_WIN_ADDR;
constexpr uint16_t kHitWinData = KC_REG_HIT_WIN_DATA;
constexpr uint64_t kPass = KC_AGING_STEPS;
// lookup load while the scan runs; a step waits for cycles without a hit-bit update
constexpr double kScanLoad = 0.3;

uint32_t aging_ctrl(bool enable, int limit) {
  return (enable ? KC_AGING_ENABLE_MASK : 0u) | ((static_cast<uint32_t>(limit) << KC_AGING_LIMIT_SHIFT) & KC_AGING_LIMIT_MASK);
}

// steps done since reset
uint64_t scan_position(uint32_t status) {
  return static_cast<uint64_t>(status >> KC_AGING_PASSES_SHIFT) * kPass + (status & KC_AGING_CURSOR_MASK);
}

bool same_key(const kc::EmKey& a, const kc::EmKey& b) {
  return a.wide == b.wide && std::equal(a.bytes.begin(), a.bytes.begin() + key_bytes(a.wide), b.bytes.begin());
}

std::string key_text(const kc::EmKey& key) {
  std::string text = key.wide ? "144-bit " : "72-bit ";
  for (int i = 0; i < key_bytes(key.wide); ++i) text += format("%02x", key.bytes[i]);
  return text;
}

// aging scan state seen from the harness
struct AgingWatch {
  struct Poll {
    uint64_t ar = 0;
    uint64_t finished = 0;
    uint64_t position = 0;
  };
  struct Aged {
    kc::EmKey key;
    uint64_t cycle = 0;
    int step = 0;
  };
  std::vector<Poll> polls;
  AxiOpPtr pending;
  uint64_t next_poll = 0;
  std::vector<Aged> aged;
  std::vector<kc::EmKey> never;

  uint64_t latest() const { return polls.empty() ? 0 : polls.back().position; }

  // a lower bound of the steps done in a cycle after the given one
  bool position_after(uint64_t cycle, uint64_t& position) const {
    for (const auto& p : polls) {
      if (p.ar > cycle) {
        position = p.position;
        return true;
      }
    }
    return false;
  }
};

void poll_scan(Env& env, AgingWatch& watch) {
  if (watch.pending && watch.pending->done) {
    if (watch.pending->resp == reg::kOkay)
      watch.polls.push_back({watch.pending->ar, watch.pending->finished, scan_position(watch.pending->data)});
    watch.pending = nullptr;
  }
  if (!watch.pending && env.cycle() >= watch.next_poll) {
    watch.pending = env.axi.read(kAgingStatus);
    watch.next_poll = env.cycle() + 256;
  }
}

// an AGED notice names a valid non-static key of the last epoch, and the model deletes it
std::string take_aged(Env& env, AgingWatch& watch, const kc::Receipt& head, const std::vector<uint64_t>& beats,
                      uint64_t cycle) {
  if (head.opcode != maint::kOpAged) return format("notice with opcode 0x%02x and beats after its header", head.opcode);
  if (head.code != rc::kOk || head.cookie != 0 || (head.info & ~3u))
    return format("AGED notice code %u cookie 0x%04x info 0x%04x, expected code 0, cookie 0, info bits 15:2 zero",
                  head.code, head.cookie, head.info);
  kc::EmKey key;
  if (!maint::aged_key(head, beats, key)) return "AGED notice key beats have a set padding bit";
  for (const auto& k : watch.never)
    if (same_key(k, key)) return "AGED removed an entry that is hit or static: " + key_text(key);
  const kc::Location where = env.model.locate(key);
  if (!where.found) return "AGED names a key that is not in the table: " + key_text(key);
  if (where.is_static) return "AGED removed a static entry: " + key_text(key);
  if (static_cast<bool>(head.info & 2) != where.stash)
    return format("AGED info bit 1 is %d, the entry was %s the stash", (head.info >> 1) & 1, where.stash ? "in" : "not in");
  const uint16_t next = static_cast<uint16_t>(env.model.epoch() + 1);
  if (head.epoch != next) return format("AGED epoch %u, the last epoch was %u", head.epoch, env.model.epoch());
  const kc::Receipt done = env.model.command(kc::cmd_em_delete(key, 0));
  if (done.code != rc::kOk || done.epoch != head.epoch) return "the model could not delete the aged key";
  if (env.model.locate(key).found) return "the aged key is still in the model";
  const int step = where.stash ? KC_AGING_ROW_STEPS + where.entry : where.bank * kc::kRows + where.row;
  watch.aged.push_back({key, cycle, step});
  return "";
}

// hit and age bits of one row or stash entry through the window
uint32_t hit_window(Env& env, uint32_t address) {
  env.write(kHitWinAddr, address);
  for (int tries = 0; tries < 200; ++tries) {
    const uint32_t data = env.read(kHitWinData);
    if (data & KC_HIT_WIN_VALID_MASK) return data & KC_HIT_WIN_BITS_MASK;
  }
  throw TestFail("HIT_WIN_DATA.valid never set");
}

uint32_t entry_bits(Env& env, const kc::EmKey& key) {
  const kc::Location where = env.model.locate(key);
  expect(where.found, "a static entry left the model");
  if (where.stash) return hit_window(env, KC_HIT_WIN_STASH_MASK | static_cast<uint32_t>(where.entry)) & 7;
  const uint32_t bits = hit_window(env, static_cast<uint32_t>(where.bank) << KC_HIT_WIN_BANK_SHIFT | where.row);
  uint32_t out = bits >> (3 * where.slot) & 7;
  if (key.wide) out |= (bits >> (3 * (where.slot + 1)) & 7) << 3;
  return out;
}

// step of the scan that ages an entry's bits
int entry_step(const kc::Location& where) {
  return where.stash ? static_cast<int>(KC_AGING_ROW_STEPS) + where.entry : where.bank * kc::kRows + where.row;
}

// age of an entry placed before the scan started and never hit, with the scan at the given position
uint32_t idle_age(uint64_t position, int step) {
  const uint64_t steps = position / kPass + (position % kPass > static_cast<uint64_t>(step) ? 1 : 0);
  return static_cast<uint32_t>(std::min<uint64_t>(steps, 3));
}

// a key whose first two candidate buckets, where an insert into a sparse table lands, lie in banks low and low + 1
// at row min_row or above
kc::EmKey key_in_banks(Env& env, bool wide, int low, int min_row = 0) {
  for (;;) {
    const kc::EmKey key = random_key(env.rng, wide);
    const auto buckets = kc::em_candidates(key, env.model.seed_a(), env.model.seed_b());
    if (buckets[0].bank / 2 == low / 2 && buckets[1].bank / 2 == low / 2 && buckets[0].row >= min_row) return key;
  }
}

// static entries that were never hit hold hit bit 0 and the age of the steps of their row
void check_idle_static(Env& env, const std::vector<kc::EmKey>& keys, const std::vector<kc::Location>& placed) {
  for (size_t i = 0; i < keys.size(); ++i) {
    const kc::Location where = env.model.locate(keys[i]);
    expect(where.found && where.is_static, "an idle static entry left the table or lost its static flag");
    const uint64_t before = scan_position(env.read(kAgingStatus));
    const uint32_t bits = entry_bits(env, keys[i]);
    const uint64_t after = scan_position(env.read(kAgingStatus));
    const bool pair = keys[i].wide && !where.stash;
    for (int h = 0; h < (pair ? 2 : 1); ++h)
      expect((bits >> (3 * h) & 1) == 0,
             format("idle static entry %s has its hit bit set (bits 0%o)", key_text(keys[i]).c_str(), bits));
    if (pair)
      expect((bits & 7) == (bits >> 3 & 7),
             format("the two halves of %s hold different bits 0%o", key_text(keys[i]).c_str(), bits));

    // a cuckoo move takes the age along from another row, so only entries that stayed put are counted
    const bool moved = where.stash != placed[i].stash || where.bank != placed[i].bank || where.row != placed[i].row ||
                       where.entry != placed[i].entry;
    if (moved) continue;
    const uint32_t age = bits >> 1 & 3;
    const uint32_t low = idle_age(before, entry_step(where)), high = idle_age(after, entry_step(where));
    expect(age >= low && age <= high,
           format("idle static entry %s has age %u with the scan between steps %llu and %llu, expected %u to %u",
                  key_text(keys[i]).c_str(), age, (unsigned long long)before, (unsigned long long)after, low, high));
  }
}

// keys put in the table by one batch, with the scan positions before and after their placement
struct Batch {
  std::vector<kc::EmKey> keys;
  int limit = 3;
  uint64_t placed_after = 0;
  uint64_t placed_by = 0;
};

bool batch_aged(const AgingWatch& watch, const Batch& batch) {
  for (const auto& key : batch.keys)
    if (std::none_of(watch.aged.begin(), watch.aged.end(),
                     [&](const AgingWatch::Aged& a) { return same_key(a.key, key); }))
      return false;
  return true;
}

void check_batch(const AgingWatch& watch, const Batch& batch, const std::string& name) {
  for (const auto& key : batch.keys) {
    int found = 0;
    const AgingWatch::Aged* hit = nullptr;
    for (const auto& a : watch.aged)
      if (same_key(a.key, key)) ++found, hit = &a;
    expect(found == 1, format("%s: idle entry %s aged %d times, expected once", name.c_str(), key_text(key).c_str(),
                              found));
    // the removal may not come before the limit-th step of its row after the placement
    uint64_t first = (batch.placed_after / kPass) * kPass + static_cast<uint64_t>(hit->step);
    if (first < batch.placed_after) first += kPass;
    const uint64_t earliest = first + static_cast<uint64_t>(batch.limit - 1) * kPass;
    uint64_t after = 0;
    expect(watch.position_after(hit->cycle, after), "no AGING_STATUS read after an AGED notice");
    expect(after > earliest,
           format("%s: %s aged in cycle %llu with the scan at step %llu or before, its row's step %d of the pass "
                  "was due at step %llu",
                  name.c_str(), key_text(key).c_str(), (unsigned long long)hit->cycle, (unsigned long long)after,
                  batch.limit, (unsigned long long)earliest));
  }
}

// cycles per scan step over a stretch of lookup traffic with no command
uint64_t measure_step_cycles(Env& env, const AgingWatch& watch, uint64_t span) {
  expect(!watch.polls.empty(), "no AGING_STATUS read before the step rate was measured");
  const AgingWatch::Poll from = watch.polls.back();
  env.run(span);
  const AgingWatch::Poll& to = watch.polls.back();
  expect(to.position > from.position,
         format("the scan made no step in %llu cycles of lookup traffic", (unsigned long long)span));
  const uint64_t steps = to.position - from.position;
  return (to.finished - from.ar + steps - 1) / steps;
}

// runs the scan under lookup traffic, with a command now and then, until done() holds or the scan reaches step last
void scan_until(Env& env, const AgingWatch& watch, const std::vector<kc::EmKey>& active,
                const std::function<bool()>& done, uint64_t last, uint64_t step_cycles, const std::string& what) {
  const uint64_t steps = last > watch.latest() ? last - watch.latest() : 0;
  const uint64_t give_up = env.cycle() + 4 * steps * step_cycles + 20000;
  const uint64_t stall = 256 * step_cycles + 4096;
  uint64_t next_command = env.cycle() + env.rng.range(2000, 6000);
  uint64_t moved = env.cycle(), position = watch.latest();
  while (!done() && watch.latest() < last) {
    if (watch.latest() != position) {
      position = watch.latest();
      moved = env.cycle();
    }
    expect(env.cycle() < moved + stall,
           format("%s: the scan stayed at step %llu from cycle %llu to %llu", what.c_str(),
                  (unsigned long long)position, (unsigned long long)moved, (unsigned long long)env.cycle()));
    expect(env.cycle() < give_up,
           format("%s: the scan is at step %llu in cycle %llu, short of step %llu (measured %llu cycles a step)",
                  what.c_str(), (unsigned long long)watch.latest(), (unsigned long long)env.cycle(),
                  (unsigned long long)last, (unsigned long long)step_cycles));
    if (env.cycle() >= next_command && !env.cmd.busy() && env.sb.receipts_outstanding() == 0) {
      const kc::EmKey& k = active[env.rng.range(0, active.size() - 1)];
      env.insert(k, env.rng.u32(), env.model.locate(k).is_static);
      if (env.rng.chance(0.3)) env.remove(random_key(env.rng, false));
      next_command = env.cycle() + env.rng.range(2000, 6000);
    }
    env.step();
  }
}

// waits until every key of the batch has aged; a command that starts between the step of a row and its removals
// postpones them by a pass, so the wait allows one pass beyond the limit
void age_batch(Env& env, AgingWatch& watch, const Batch& batch, const std::vector<kc::EmKey>& active,
               uint64_t step_cycles, const std::string& name) {
  const uint64_t last = batch.placed_by + static_cast<uint64_t>(batch.limit + 1) * kPass + 64;
  const uint64_t started = env.cycle(), from = watch.latest();
  scan_until(env, watch, active, [&] { return batch_aged(watch, batch); }, last, step_cycles, name);

  // a status read after the last notice bounds its step
  uint64_t newest = 0;
  for (const auto& a : watch.aged) newest = std::max(newest, a.cycle);
  uint64_t position = 0;
  env.wait_until([&] { return watch.position_after(newest, position); }, 4000, "an AGING_STATUS read");
  std::printf("aging %s: %zu keys aged by step %llu in cycle %llu, placed between steps %llu and %llu, %llu cycles "
              "a step\n",
              name.c_str(), batch.keys.size(), (unsigned long long)watch.latest(), (unsigned long long)env.cycle(),
              (unsigned long long)batch.placed_after, (unsigned long long)batch.placed_by,
              (unsigned long long)((env.cycle() - started) / std::max<uint64_t>(1, watch.latest() - from)));
  check_batch(watch, batch, name);
}

void aging_traffic(Env& env) {
  env.start();
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
  auto traffic = default_traffic(env);
  env.sb.defer_commands = true;
  env.sb.epoch_slack = 64;
  auto watch = std::make_shared<AgingWatch>();
  env.sb.notice_beats = [](const kc::Receipt& r) -> size_t {
    return r.opcode == maint::kOpAged && r.code == rc::kOk ? ((r.info & 1) ? 3 : 2) : 0;
  };
  env.sb.on_long_notice = [&env, watch](const kc::Receipt& head, const std::vector<uint64_t>& beats, uint64_t cycle) {
    return take_aged(env, *watch, head, beats, cycle);
  };

  // register fields
  env.expect_reg(kAgingCtrl, aging_ctrl(false, 3), KC_AGING_ENABLE_MASK | KC_AGING_LIMIT_MASK);
  env.expect_reg(kAgingInterval, KC_AGING_INTERVAL_RESET);
  env.write(kAgingCtrl, aging_ctrl(false, 0));
  env.expect_reg(kAgingCtrl, aging_ctrl(false, 1), KC_AGING_ENABLE_MASK | KC_AGING_LIMIT_MASK);
  const uint32_t interval = 2;
  env.write(kAgingInterval, interval);
  env.expect_reg(kAgingInterval, interval);
  env.expect_reg(kAgingStatus, 0);

  // a command with the notice's opcode is malformed and gets one beat
  auto fake = env.send({header(maint::kOpAged, 1, env.next_cookie(), 0), 0, 0});
  env.wait_commands();
  expect(env.receipt_of(fake).got.code == rc::kBadCommand, "a command with opcode 0x50 was not refused");

  // hit entries, static entries and absent keys under traffic
  std::vector<kc::EmKey> active, idle_static;
  for (int i = 0; i < 28; ++i) active.push_back(pool_key(env, i % 4 == 0));
  // the last two turn ageable at limit 1, in banks the scan reaches after the first batch
  for (int i = 0; i < 10; ++i)
    idle_static.push_back(i < 8 ? random_key(env.rng, i % 3 == 0) : key_in_banks(env, i % 3 == 0, 2, 256));
  traffic->keys = active;
  for (int i = 0; i < 12; ++i) traffic->keys.push_back(random_key(env.rng, i & 1));
  traffic->random_share = 0.05;
  env.lookups(traffic_source(env, traffic), kScanLoad);
  for (const auto& k : active) env.insert(k, env.rng.u32(), env.rng.chance(0.2));
  for (const auto& k : idle_static) env.insert(k, env.rng.u32(), true);

  // sixteen static keys of one bucket set fill its buckets, so that a seventeenth goes to the stash
  std::vector<kc::EmKey> fillers = same_crc_keys(random_key(env.rng, false), 17, env.rng);
  const kc::EmKey stash_key = fillers.back();
  fillers.pop_back();
  for (const auto& k : fillers) env.insert(k, env.rng.u32(), true);
  env.wait_commands();
  std::vector<kc::Location> static_places, filler_places;
  for (const auto& k : idle_static) static_places.push_back(env.model.locate(k));
  for (const auto& k : fillers) filler_places.push_back(env.model.locate(k));
  watch->never = active;
  watch->never.insert(watch->never.end(), idle_static.begin(), idle_static.end());
  watch->never.insert(watch->never.end(), fillers.begin(), fillers.end());
  env.expect_reg(kAgingStatus, 0);
  env.on_cycle = [&env, watch] { poll_scan(env, *watch); };

  // first batch at limit 2 in banks 0 and 1; two of it turn static and three are deleted before they age
  env.write(kAgingCtrl, aging_ctrl(true, 2));
  env.expect_reg(kAgingCtrl, aging_ctrl(true, 2), KC_AGING_ENABLE_MASK | KC_AGING_LIMIT_MASK);
  Batch first;
  first.limit = 2;
  first.placed_after = scan_position(env.read(kAgingStatus));
  std::vector<kc::EmKey> idle;
  for (int i = 0; i < 30; ++i) idle.push_back(key_in_banks(env, i % 4 == 1, 0, 128));
  for (const auto& k : idle) env.insert(k, env.rng.u32());
  std::vector<CommandPtr> early_deletes;
  for (int i = 0; i < 3; ++i) early_deletes.push_back(env.remove(idle[i]));
  for (int i = 3; i < 5; ++i) {
    env.insert(idle[i], 0x5a5a00 + i, true);
    watch->never.push_back(idle[i]);
  }
  env.wait_commands();
  first.placed_by = scan_position(env.read(kAgingStatus));
  for (const auto& c : early_deletes) expect(env.receipt_of(c).got.code == rc::kOk, "an early delete was refused");
  first.keys.assign(idle.begin() + 5, idle.end());
  env.wait_until([&] { return watch->latest() > first.placed_by; }, 20000, "the aging scan to step");

  // the step rate under this traffic sizes every later wait
  const uint64_t step_cycles = measure_step_cycles(env, *watch, 4096);
  std::printf("aging: %llu cycles a step, %llu cycles a pass\n", (unsigned long long)step_cycles,
              (unsigned long long)(step_cycles * kPass));

  // limit 1 over the stash steps of this pass only, for an entry placed in the stash shortly before them; the first
  // batch has taken one step and must take its second at limit 2 again
  const uint64_t pass_start = first.placed_by / kPass * kPass;
  scan_until(
      env, *watch, active, [] { return false; }, pass_start + KC_AGING_ROW_STEPS - 160, step_cycles,
      "the end of the rows at limit 2");
  env.write(kAgingCtrl, aging_ctrl(true, 1));
  Batch stashed;
  stashed.limit = 1;
  stashed.placed_after = scan_position(env.read(kAgingStatus));
  stashed.keys = {stash_key};
  env.insert(stash_key, env.rng.u32());
  env.wait_commands();
  stashed.placed_by = scan_position(env.read(kAgingStatus));
  const kc::Location stash_place = env.model.locate(stash_key);
  expect(stash_place.stash, "the seventeenth key of a full bucket set did not go to the stash");
  expect(stashed.placed_by < pass_start + static_cast<uint64_t>(entry_step(stash_place)),
         format("the scan reached stash entry %d before its insert", stash_place.entry));
  age_batch(env, *watch, stashed, active, step_cycles, "limit 1 in the stash");
  env.write(kAgingCtrl, aging_ctrl(true, 2));
  const uint64_t back = scan_position(env.read(kAgingStatus));
  int first_step = kc::kBanks * kc::kRows;
  for (const auto& k : first.keys) {
    const kc::Location where = env.model.locate(k);
    if (where.found) first_step = std::min(first_step, entry_step(where));
  }
  expect(back < pass_start + kPass + static_cast<uint64_t>(first_step),
         format("limit 2 was set again with the scan at step %llu, past the first batch at step %d of the pass",
                (unsigned long long)back, first_step));

  // commands keep arriving while the scan runs
  age_batch(env, *watch, first, active, step_cycles, "limit 2");
  check_idle_static(env, idle_static, static_places);
  check_idle_static(env, fillers, filler_places);

  // second batch at limit 1 in banks 2 and 3, which the scan has not reached in this pass, with two static entries
  // turned ageable
  env.write(kAgingCtrl, aging_ctrl(true, 1));
  env.expect_reg(kAgingCtrl, aging_ctrl(true, 1), KC_AGING_ENABLE_MASK | KC_AGING_LIMIT_MASK);
  Batch second;
  second.limit = 1;
  second.placed_after = scan_position(env.read(kAgingStatus));
  for (int i = 0; i < 14; ++i) second.keys.push_back(key_in_banks(env, i % 3 == 0, 2, 256));
  for (const auto& k : second.keys) env.insert(k, env.rng.u32());
  for (int i = 0; i < 2; ++i) {
    const kc::EmKey k = idle_static.back();
    idle_static.pop_back();
    static_places.pop_back();
    env.insert(k, 0x00c0de + i, false);
    second.keys.push_back(k);
    watch->never.erase(std::find_if(watch->never.begin(), watch->never.end(),
                                    [&](const kc::EmKey& x) { return same_key(x, k); }));
  }
  env.wait_commands();
  second.placed_by = scan_position(env.read(kAgingStatus));
  age_batch(env, *watch, second, active, step_cycles, "limit 1");
  const size_t batches = first.keys.size() + stashed.keys.size() + second.keys.size();
  expect(watch->aged.size() == batches, format("%zu AGED notices, expected %zu", watch->aged.size(), batches));
  check_idle_static(env, idle_static, static_places);
  check_idle_static(env, fillers, filler_places);

  // steps start at least the interval apart
  for (size_t i = 1; i < watch->polls.size(); ++i) {
    const auto& a = watch->polls[i - 1];
    const auto& b = watch->polls[i];
    expect(b.position >= a.position, "AGING_STATUS went backwards");
    expect(b.position - a.position <= (b.finished - a.ar) / interval + 1,
           format("the scan made %llu steps between cycles %llu and %llu with AGING_INTERVAL %u",
                  (unsigned long long)(b.position - a.position), (unsigned long long)a.ar,
                  (unsigned long long)b.finished, interval));
  }

  // a hit in every cycle holds the scan
  env.quiesce();
  env.lookups(
      [&env, active](Rng& rng, Lookup& out) {
        const kc::EmKey& k = active[rng.range(0, active.size() - 1)];
        const int index = k.wide ? kWide : kNarrow;
        out = lookup_for(index, env.sb.profile(index), k, rng);
        return true;
      },
      1.0);
  env.run(200);
  const uint32_t held_from = env.read(kAgingStatus);
  env.run(3000);
  const uint32_t held_to = env.read(kAgingStatus);
  expect(held_from == held_to, format("AGING_STATUS moved from 0x%08x to 0x%08x while every cycle hit", held_from,
                                      held_to));
  env.lookups(traffic_source(env, traffic), 0.5);
  env.run(3000);
  const uint32_t moving = env.read(kAgingStatus);
  expect(scan_position(moving) > scan_position(held_to),
         format("AGING_STATUS stayed at 0x%08x once the lookups left idle cycles", moving));

  // the scan stops and nothing more is removed
  env.write(kAgingCtrl, aging_ctrl(false, 1));
  env.run(2000);
  env.on_cycle = nullptr;
  env.quiesce();
  const size_t aged = watch->aged.size();
  for (const auto& k : active) expect(env.model.locate(k).found, "a hit entry left the table");
  for (const auto& k : idle_static) expect(env.model.locate(k).found, "a static entry left the table");
  for (const auto& k : fillers) expect(env.model.locate(k).found, "a static entry left the table");

  // counters
  const auto s = env.snapshot();
  const Tally& t = env.sb.tally();
  expect(s.values[cnt::kAged] == aged,
         format("AGED counter %llu, %zu AGED notices", (unsigned long long)s.values[cnt::kAged], aged));
  expect(s.values[cnt::kCommands] == t.commands_sent,
         format("COMMANDS %llu, %llu commands sent", (unsigned long long)s.values[cnt::kCommands],
                (unsigned long long)t.commands_sent));
  expect(s.values[cnt::kReceipts] == t.receipts[rc::kOk],
         format("RECEIPTS[OK] %llu, %llu receipts with code OK taken", (unsigned long long)s.values[cnt::kReceipts],
                (unsigned long long)t.receipts[rc::kOk]));
  expect(s.values[cnt::kCommits] == env.model.epoch(),
         format("COMMITS %llu, the epoch is %u", (unsigned long long)s.values[cnt::kCommits], env.model.epoch()));
  std::printf("aging: %zu entries aged, scan at step %llu\n", aged, (unsigned long long)watch->latest());
  finish(env);
  expect(env.sb.notices().size() == aged, "a notice arrived after the scan was disabled");
}

// table content for the audits
struct AuditFixture {
  std::vector<kc::EmKey> keys;
  std::vector<kc::Route> routes;
  std::vector<kc::AclRule> rules;
};

std::vector<kc::AclGroupCfg> add_groups(Env& env) {
  std::vector<kc::AclGroupCfg> groups;
  for (int g = 0; g < 4; ++g) {
    kc::AclGroupCfg cfg;
    cfg.group = g;
    cfg.wide = g % 2 == 1;
    cfg.mask = random_acl_mask(env.rng, cfg.wide, env.rng.range(3, 8), g == 0);
    cfg.bank_mask = 0xffu << (8 * g);
    cfg.seed = env.rng.u32();
    env.send(kc::cmd_acl_group(cfg, env.next_cookie()));
    groups.push_back(cfg);
  }
  env.wait_commands();
  for (const auto& r : env.sb.receipts())
    if (r.got.opcode == op::kAclGroup) expect(r.got.code == rc::kOk, "ACL_GROUP on an empty table was refused");
  return groups;
}

CommandPtr send_audit(Env& env, int table, int first, int last, bool check_only) {
  return env.send(maint::cmd_audit(table, first, last, check_only, env.next_cookie()));
}

// the result beat of an audit answered OK
uint64_t audit_beat(Env& env, const CommandPtr& command) {
  const ReceiptLog& log = env.receipt_of(command);
  expect(log.got.code == rc::kOk, format("AUDIT answered code %u", log.got.code));
  for (size_t i = 0; i < env.sb.receipts().size(); ++i) {
    if (env.sb.receipts()[i].command != command) continue;
    for (const auto& tail : env.sb.receipt_tails())
      if (tail.first == i) return tail.second.at(0);
  }
  throw TestFail("no result beat for an AUDIT answered OK");
}

AuditResult run_audit(Env& env, int table, int first, int last, bool check_only) {
  auto command = send_audit(env, table, first, last, check_only);
  env.wait_commands(200000);
  return maint::unpack_result(audit_beat(env, command));
}

// lookups that read no row holding an erroneous slot and no random em bucket
PvDriver::Source quiet_source(Env& env, std::shared_ptr<std::vector<kc::EmKey>> keys,
                              std::shared_ptr<TableTraffic> tables) {
  return [&env, keys, tables](Rng& rng, Lookup& out) {
    if (!keys->empty() && rng.chance(0.5)) {
      const kc::EmKey& k = (*keys)[rng.range(0, keys->size() - 1)];
      const int index = k.wide ? kWide : kNarrow;
      out = lookup_for(index, env.sb.profile(index), k, rng);
      return true;
    }
    out.pv = random_pv(rng);
    if (!tables->routes.empty() && rng.chance(0.7)) {
      const kc::Route& r = tables->routes[rng.range(0, tables->routes.size() - 1)];
      put_route_bytes(out.pv, r.vrf, address_in(r, rng), r.ipv6);
      out.profile = static_cast<uint8_t>(r.ipv6 ? kLpm6 : kLpm4);
      return true;
    }
    if (!tables->probes.empty()) {
      const AclProbe& probe = tables->probes[rng.range(0, tables->probes.size() - 1)];
      out.pv = probe.pv;
      out.profile = static_cast<uint8_t>(probe.wide ? kAclWide : kAclNarrow);
      return true;
    }
    out.profile = static_cast<uint8_t>(kLpm4);
    return true;
  };
}

bool key_in_error_row(const Env& env, const kc::EmKey& key) {
  for (const auto& b : kc::em_candidates(key, env.model.seed_a(), env.model.seed_b()))
    for (int s = 0; s < kc::kSlots; ++s)
      if (env.model.audit_em_slot((b.bank * kc::kRows + b.row) * kc::kSlots + s).err != 0) return true;
  return false;
}

int count_errors(const Env& env, int err) {
  int n = 0;
  for (int i = 0; i < kc::kTableSlots; ++i) n += env.model.audit_em_slot(i).err == err;
  return n;
}

// a double-bit flip made by the first row write of an em delete, in another slot of that row chosen by what it holds
bool inject_uncorrectable(Env& env, AuditFixture& f, int want_kind) {
  for (size_t n = 0; n < f.keys.size(); ++n) {
    const kc::EmKey key = f.keys[n];
    const kc::Location where = env.model.locate(key);
    if (!where.found || where.stash) continue;
    const int row = where.bank * kc::kRows + where.row;
    int slot = -1;
    for (int s = 0; s < kc::kSlots && slot < 0; ++s) {
      if (s == where.slot || (key.wide && s == where.slot + 1)) continue;
      const auto x = env.model.audit_em_slot(row * kc::kSlots + s);
      if (x.err == 0 && x.kind == want_kind) slot = s;
    }
    if (slot < 0) continue;
    const kc::Trace trial = env.model.trial(kc::cmd_em_delete(key, 0));
    if (trial.code != rc::kOk || trial.writes.empty() || trial.writes[0] != row) continue;
    env.wait_commands();
    env.write(reg::kErrInjBits, reg::inj_bits(env.rng.range(10, 35), env.rng.range(36, 60)));
    env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, slot, true));
    const uint32_t bits = env.read(reg::kErrInjBits);
    env.model.arm_injection(0, slot, true, bits & 0x3ff, (bits >> 16) & 0x3ff);
    auto command = env.remove(key);
    env.wait_commands();
    expect(env.receipt_of(command).got.code == rc::kOk, "the delete that takes the injection was refused");
    expect(!env.model.injection_armed(), "the model did not take the injection");
    env.expect_reg(reg::kErrInjCtrl, 0, 1);
    return true;
  }
  return false;
}

void audit_digest(Env& env) {
  env.start();
  ResultCounts counts;
  const std::vector<uint8_t> check = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  expect(maint::crc32(check) == 0xCBF43926u, "the digest crc32 of \"123456789\" is not 0xCBF43926");
  auto tables = table_setup(env, counts, 0.0);
  env.write_profile(kWide, em_profile(true, 20));
  auto audit = std::make_shared<maint::AuditModel>(env.model);
  env.sb.extra_command = [audit](const std::vector<uint64_t>& beats, kc::Receipt& want, std::vector<TailBeat>& tail) {
    return audit->answer(beats, want, tail);
  };
  auto em_keys = std::make_shared<std::vector<kc::EmKey>>();
  env.lookups(quiet_source(env, em_keys, tables), 0.5);
  env.set_watchdog(120000);
  AuditFixture f;

  // em entries, with clusters of keys that share their four buckets so that rows hold several entries
  for (int i = 0; i < 320; ++i) {
    f.keys.push_back(random_key(env.rng, i % 4 == 0));
    env.insert(f.keys.back(), env.rng.u32(), env.rng.chance(0.25));
    if (i % 32 == 31) throttle(env, 16);
  }
  for (int c = 0; c < 3; ++c) {
    const auto narrow = same_crc_keys(random_key(env.rng, false), 7, env.rng);
    const uint32_t crc = key_crc(narrow[0]);
    for (int i = 0; i < 4; ++i) f.keys.push_back(narrow[i]);
    for (int i = 0; i < 3; ++i) f.keys.push_back(forge_crc(random_key(env.rng, true), crc));
    for (int i = 4; i < 7; ++i) f.keys.push_back(narrow[i]);
    for (size_t i = f.keys.size() - 10; i < f.keys.size(); ++i)
      env.insert(f.keys[i], env.rng.u32(), env.rng.chance(0.25));
    env.wait_commands();
  }
  env.wait_commands();
  *em_keys = f.keys;

  // routes in a few vrfs, defaults included
  std::vector<uint16_t> vrfs;
  for (int v = 0; v < 10; ++v) vrfs.push_back(static_cast<uint16_t>(env.rng.range(0, 4095)));
  std::sort(vrfs.begin(), vrfs.end());
  vrfs.erase(std::unique(vrfs.begin(), vrfs.end()), vrfs.end());
  for (uint16_t vrf : vrfs) {
    for (int family = 0; family < 2; ++family) {
      const bool ipv6 = family == 1;
      const int count = ipv6 ? 4 : 6;
      for (int n = 0; n < count; ++n) {
        const bool first_default = n == 0 && (vrf == vrfs[0] || env.rng.chance(0.6));
        const int length = first_default ? 0 : env.rng.range(4, ipv6 ? 64 : 32);
        f.routes.push_back(make_route(ipv6, vrf, length, env.rng.u64(), static_cast<uint16_t>(env.rng.u32())));
        lpm_insert(env, f.routes.back());
      }
    }
    throttle(env, 8);
  }
  env.wait_commands();
  tables->routes = f.routes;

  // acl rules in four groups
  const auto groups = add_groups(env);
  for (int n = 0; n < 80; ++n) {
    const auto& g = groups[n % groups.size()];
    const bool wide = g.wide;
    AclProbe probe{random_pv(env.rng), wide};
    tables->probes.push_back(probe);
    const kc::Bits mask =
        env.rng.chance(0.85) ? g.mask : random_acl_mask(env.rng, wide, env.rng.range(2, 6), env.rng.chance(0.3));
    f.rules.push_back(rule_for(probe_key(env, probe.pv, wide), mask, wide,
                               static_cast<uint16_t>(env.rng.range(0, 15) * 8), static_cast<uint16_t>(n + 1),
                               random_action(env.rng)));
    acl_insert(env, f.rules.back());
    if (n % 16 == 15) throttle(env, 8);
  }
  env.wait_commands();
  expect(env.model.acl_count() > 40, format("only %zu ACL rules were placed", env.model.acl_count()));

  // every table in full, then part ranges, each twice with equal answers
  const int em_low = env.rng.range(0, 900), em_high = env.rng.range(em_low, 1023);
  const int vrf_low = vrfs[vrfs.size() / 4], vrf_high = vrfs[vrfs.size() * 3 / 4];
  const int acl_low = env.rng.range(0, 40), acl_high = env.rng.range(acl_low, 63);
  struct Range {
    int table, first, last;
  };
  const std::vector<Range> ranges = {
      {maint::kTableEm, 0, 1023},   {maint::kTableL2, 0, 319},         {maint::kTableL3, 0, 6143},
      {maint::kTableVrf, 0, 4095},  {maint::kTableAcl, 0, 63},         {maint::kTableEm, em_low, em_high},
      {maint::kTableEm, 511, 511},  {maint::kTableVrf, vrf_low, vrf_high}, {maint::kTableAcl, acl_low, acl_high},
  };
  std::map<int, uint64_t> l2_beats;
  for (int round = 0; round < 2; ++round) {
    for (const auto& r : ranges) {
      const uint64_t started = env.cycle();
      const AuditResult got = run_audit(env, r.table, r.first, r.last, round == 0);
      const bool full = r.first == 0 && r.last == maint::kTableRows[r.table] - 1;
      expect(got.live > 0 || !full, format("%s holds no live slot", maint::kTableNames[r.table]));
      std::printf("audit %s rows %d..%d: %s, %llu cycles\n", maint::kTableNames[r.table], r.first, r.last,
                  maint::describe(got).c_str(), (unsigned long long)(env.cycle() - started));
      if (r.table == maint::kTableL2) {
        if (l2_beats.count(round ^ 1)) expect(l2_beats[round ^ 1] == got.beat(), "two L2 audits differ");
        l2_beats[round] = got.beat();
      }
    }
  }

  // malformed and refused audits
  const std::vector<std::vector<uint64_t>> malformed = {
      maint::cmd_audit(5, 0, 1, true, env.next_cookie()),
      maint::cmd_audit(15, 0, 1, false, env.next_cookie()),
      maint::cmd_audit(maint::kTableEm, 4, 3, true, env.next_cookie()),
      maint::cmd_audit(maint::kTableEm, 0, 1024, true, env.next_cookie()),
      maint::cmd_audit(maint::kTableL2, 0, 320, true, env.next_cookie()),
      maint::cmd_audit(maint::kTableL3, 6000, 6144, true, env.next_cookie()),
      maint::cmd_audit(maint::kTableVrf, 0, 4096, true, env.next_cookie()),
      maint::cmd_audit(maint::kTableAcl, 10, 64, true, env.next_cookie()),
  };
  for (auto beats : malformed) env.send(beats);
  auto padded = maint::cmd_audit(maint::kTableEm, 0, 3, true, env.next_cookie());
  padded[1] |= 1ull << 13;
  env.send(padded);
  padded = maint::cmd_audit(maint::kTableAcl, 0, 3, true, env.next_cookie());
  padded[1] |= 1ull << 40;
  env.send(padded);
  env.send({maint::cmd_audit(maint::kTableEm, 0, 3, true, env.next_cookie()).front()});
  auto long_audit = maint::cmd_audit(maint::kTableEm, 0, 3, true, env.next_cookie());
  long_audit.push_back(0);
  env.send(long_audit);
  auto ignored = maint::cmd_audit(maint::kTableVrf, 0, 4095, true, env.next_cookie());
  ignored[0] |= 0xabcd0ull | 0xfeull << 48;
  auto ignored_command = env.send(ignored);
  env.wait_commands();
  expect(count_code(env, rc::kBadCommand) == 12, format("%zu BAD_COMMAND receipts, expected 12",
                                                        count_code(env, rc::kBadCommand)));
  expect(env.receipt_of(ignored_command).got.code == rc::kOk, "an AUDIT with ignored arg and flag bits was refused");

  // inside a transaction, which then fails as a whole
  const kc::EmKey txn_key = random_key(env.rng, false);
  env.send(kc::cmd_begin(true, env.next_cookie()));
  env.insert(txn_key, 0x123456);
  auto in_txn = send_audit(env, maint::kTableEm, 0, 1023, true);
  auto commit = env.send(kc::cmd_commit(env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(in_txn).got.code == rc::kBadCommand, "AUDIT in a transaction was not refused");
  expect(env.receipt_of(commit).got.code != rc::kOk, "an all-or-nothing transaction with an AUDIT committed");
  expect(!env.model.locate(txn_key).found, "the model kept an insert of the failed transaction");
  env.send(kc::cmd_begin(false, env.next_cookie()));
  auto in_open = send_audit(env, maint::kTableAcl, 0, 63, false);
  env.send(kc::cmd_commit(env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(in_open).got.code == rc::kBadCommand, "AUDIT in a transaction was not refused");

  // uncorrectable slots: a 72-bit entry, half of a 144-bit entry and an empty slot
  const int kinds[] = {1, 2, 3, 0};
  int injected = 0;
  for (int kind : kinds) injected += inject_uncorrectable(env, f, kind);
  expect(injected >= 3, format("only %d uncorrectable injections found a slot", injected));
  const int broken = count_errors(env, 2);
  expect(broken == injected, format("the model holds %d uncorrectable slots after %d injections", broken, injected));

  // a check-only audit reports them, raises the interrupt bits and leaves the lookup counters alone
  env.drain_lookups();
  env.quiesce();
  env.write(reg::kIrqStatus, reg::kIrqCorrected | reg::kIrqUncorrectable);
  env.expect_reg(reg::kIrqStatus, 0, reg::kIrqCorrected | reg::kIrqUncorrectable);
  const auto before = env.snapshot();
  const AuditResult checked = run_audit(env, maint::kTableEm, 0, 1023, true);
  expect(checked.uncorrectable == static_cast<uint64_t>(broken), "the check-only audit missed uncorrectable slots");
  env.run(20);
  const auto after = env.snapshot();
  expect(after.values[cnt::kEccCorrected] == before.values[cnt::kEccCorrected] &&
             after.values[cnt::kEccUncorrectable] == before.values[cnt::kEccUncorrectable],
         "the audit moved ECC_CORRECTED or ECC_UNCORRECTABLE");
  expect(env.read(reg::kIrqStatus) & reg::kIrqUncorrectable, "the audit read uncorrectable words without IRQ_STATUS bit 1");

  // lookups over every key while errors stand, then only over clean rows for the scrubs
  *em_keys = f.keys;
  env.lookups(quiet_source(env, em_keys, tables), 0.5);
  env.run(3000);
  em_keys->clear();
  for (const auto& k : f.keys)
    if (!key_in_error_row(env, k)) em_keys->push_back(k);

  // a scrub of one error row takes an armed single-bit injection into another slot of that row
  std::vector<kc::EmKey> present;
  for (const auto& k : f.keys)
    if (env.model.locate(k).found) present.push_back(k);
  int error_row = -1, error_bank = -1;
  for (int i = 0; i < kc::kTableSlots && error_row < 0; ++i) {
    if (env.model.audit_em_slot(i).err != 2) continue;
    error_row = i / kc::kSlots % kc::kRows;
    error_bank = i / kc::kSlots / kc::kRows;
  }
  int first_bank = error_bank;
  for (int bank = 0; bank < kc::kBanks; ++bank) {
    bool has = false;
    for (int s = 0; s < kc::kSlots; ++s)
      has = has || env.model.audit_em_slot((bank * kc::kRows + error_row) * kc::kSlots + s).err != 0;
    if (has) {
      first_bank = bank;
      break;
    }
  }
  int clean_slot = 0;
  for (int s = 0; s < kc::kSlots; ++s) {
    const auto x = env.model.audit_em_slot((first_bank * kc::kRows + error_row) * kc::kSlots + s);
    if (x.err == 0 && x.kind != 0) clean_slot = s;
  }
  env.wait_commands();
  env.write(reg::kErrInjBits, reg::inj_bits(env.rng.range(10, 60), 0));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, clean_slot, false));
  {
    const uint32_t bits = env.read(reg::kErrInjBits);
    env.model.arm_injection(0, clean_slot, false, bits & 0x3ff, (bits >> 16) & 0x3ff);
  }
  const AuditResult one_row = run_audit(env, maint::kTableEm, error_row, error_row, false);
  expect(one_row.uncorrectable > 0, "the one-row scrub found no uncorrectable slot");
  env.expect_reg(reg::kErrInjCtrl, 0, 1);
  expect(!env.model.injection_armed(), "the model did not give the injection to the scrub");
  const int corrected = count_errors(env, 1);
  expect(corrected == 1, format("the model holds %d correctable slots after the scrub injection", corrected));

  // check-only, then a full scrub, then nothing left
  env.write(reg::kIrqStatus, reg::kIrqCorrected | reg::kIrqUncorrectable);
  const AuditResult second = run_audit(env, maint::kTableEm, 0, 1023, true);
  expect(second.corrected == 1, "the check-only audit missed the correctable slot");
  expect(env.read(reg::kIrqStatus) & reg::kIrqCorrected, "the audit read a corrected word without IRQ_STATUS bit 0");
  run_audit(env, maint::kTableEm, 0, 1023, false);
  const AuditResult clean = run_audit(env, maint::kTableEm, 0, 1023, true);
  expect(clean.corrected == 0 && clean.uncorrectable == 0, "errors left after a full scrub");
  expect(count_errors(env, 1) + count_errors(env, 2) == 0, "the model kept errors after a full scrub");

  // cleared entries are gone for lookups and can be inserted again
  *em_keys = f.keys;
  env.run(4000);
  int gone = 0;
  for (const auto& k : present) {
    if (env.model.locate(k).found) continue;
    ++gone;
    env.insert(k, 0x00ab00 + gone);
  }
  env.wait_commands();
  expect(gone > 0, "no entry was cleared by the scrub");
  env.run(3000);
  for (const auto& r : ranges) {
    if (r.table == maint::kTableL2 || r.table == maint::kTableL3) continue;
    run_audit(env, r.table, r.first, r.last, false);
  }
  const AuditResult l2 = run_audit(env, maint::kTableL2, 0, 319, false);
  expect(l2.beat() == l2_beats[0], "the L2 digest changed with no LPM command");
  std::printf("audit: %llu audits, %d entries cleared\n", (unsigned long long)audit->audits, gone);
  finish(env);
}

const TestRegistrar registrar{
    {"aging_traffic", aging_traffic, 500000},
    {"audit_digest", audit_digest, 1500000},
};

}  // namespace
}  // namespace tb
