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

constexpr uint16_t kAgingCtrl = KC_REG_AGING_CTRL;
constexpr uint16_t kAgingInterval = KC_REG_AGING_INTERVAL;
constexpr uint16_t kAgingStatus = KC_REG_AGING_STATUS;
constexpr uint16_t kHitWinAddr = KC_REG_HIT_WIN_ADDR;
constexpr uint16_t kHitWinData = KC_REG_HIT_WIN_DATA;
constexpr uint64_t kPass = KC_AGING_STEPS;

// Share of the scan: the time between two increments of AGING_STATUS.passes is at most
// 8,256 x (AGING_INTERVAL + W + 8) + A + H cycles, where W is the longest command of the pass from the acceptance of
// its header to the last beat of its receipt, plus the longest rehash row while a rehash runs, A is 4 cycles plus the
// removal time of every aged offer, and H the cycles that a step waits for the bit store. The harness measures W from
// the ports and bounds the rest by the constants below. The rule is checked step by step over every stretch under
// load, each stretch being allowed one wait of kLongestWait cycles for the command or row in progress.
constexpr uint64_t kStepOverhead = 8;
constexpr uint64_t kRehashRowCycles = 512;
constexpr uint64_t kRemovalCycles = 256;
constexpr uint64_t kHitWaitCycles = 16;
constexpr uint64_t kLongestWait = 4096;

// interval of the share phases, short enough that the idle entries age out within a few thousand cycles
constexpr uint32_t kShareInterval = 64;

uint32_t aging_ctrl(bool enable, int limit) {
  return (enable ? KC_AGING_ENABLE_MASK : 0u) |
         ((static_cast<uint32_t>(limit) << KC_AGING_LIMIT_SHIFT) & KC_AGING_LIMIT_MASK);
}

uint64_t scan_position(uint32_t status) {
  return static_cast<uint64_t>(status >> KC_AGING_PASSES_SHIFT) * kPass + (status & KC_AGING_CURSOR_MASK);
}

// steps of one table position in [from, to) of the scan's walk
uint64_t steps_of(uint64_t from, uint64_t to, uint64_t step) {
  auto below = [step](uint64_t n) { return n / kPass + (n % kPass > step ? 1 : 0); };
  return to > from ? below(to) - below(from) : 0;
}

std::vector<uint8_t> key_id(const kc::EmKey& key) {
  std::vector<uint8_t> id(key.bytes.begin(), key.bytes.begin() + key_bytes(key.wide));
  id.push_back(key.wide);
  return id;
}

std::string key_text(const kc::EmKey& key) {
  std::string text = key.wide ? "144-bit " : "72-bit ";
  for (int i = 0; i < key_bytes(key.wide); ++i) text += format("%02x", key.bytes[i]);
  return text;
}

int location_step(const kc::Location& where) {
  return where.stash ? static_cast<int>(KC_AGING_ROW_STEPS) + where.entry : where.bank * kc::kRows + where.row;
}

uint32_t hit_window(Env& env, uint32_t address) {
  env.write(kHitWinAddr, address);
  for (int tries = 0; tries < 200; ++tries) {
    const uint32_t data = env.read(kHitWinData);
    if (data & KC_HIT_WIN_VALID_MASK) return data & KC_HIT_WIN_BITS_MASK;
  }
  throw TestFail("HIT_WIN_DATA.valid never set");
}

uint32_t row_address(int bank, int row) { return static_cast<uint32_t>(bank) << KC_HIT_WIN_BANK_SHIFT | row; }

// the scan seen from the harness: AGING_STATUS polls and AGED notices
class AgingRig {
 public:
  struct Poll {
    uint64_t ar = 0, finished = 0, position = 0;
  };

  explicit AgingRig(Env& env) : env_(env) {
    env.sb.defer_commands = true;
    env.sb.epoch_slack = 64;
    env.sb.notice_beats = [](const kc::Receipt& r) -> size_t {
      return r.opcode == maint::kOpAged && r.code == rc::kOk ? ((r.info & 1) ? 3 : 2) : 0;
    };
    env.sb.on_long_notice = [this](const kc::Receipt& head, const std::vector<uint64_t>& beats, uint64_t cycle) {
      return take_aged(head, beats, cycle);
    };
  }

  // hit or static entries, which the scan must never remove
  void protect(const std::vector<kc::EmKey>& keys) {
    for (const auto& k : keys) protected_.insert(key_id(k));
  }

  void start_polling(uint64_t period) {
    period_ = period;
    env_.on_cycle = [this] { poll(); };
  }

  // the share is checked between every two polls taken while active() holds in both
  std::function<bool()> active;
  uint32_t interval = 0;
  bool rehash_rows = false;

  uint64_t latest() const { return polls_.empty() ? 0 : polls_.back().position; }
  const std::vector<Poll>& polls() const { return polls_; }
  bool aged(const kc::EmKey& key) const { return aged_.count(key_id(key)) > 0; }
  uint64_t aged_cycle(const kc::EmKey& key) const { return aged_.at(key_id(key)); }
  size_t aged_count() const { return aged_.size(); }
  uint64_t share_steps() const { return share_steps_; }
  uint64_t longest_command() const { return longest_command_; }
  uint64_t step_bound() const {
    return interval + longest_command_ + kStepOverhead + kHitWaitCycles + (rehash_rows ? kRehashRowCycles : 0);
  }
  uint64_t share_cycles() const { return share_cycles_; }

  void wait_position(uint64_t position, uint64_t timeout, const std::string& what) {
    env_.wait_until([&] { return latest() >= position; }, timeout, what);
  }

 private:
  void poll() {
    const auto& receipts = env_.sb.receipts();
    // commands run one at a time, so a queued command's header is taken no earlier than the previous receipt
    for (; scanned_ < receipts.size(); ++scanned_) {
      const ReceiptLog& log = receipts[scanned_];
      if (log.command && log.command->first_beat != kNever) {
        const uint64_t taken = std::max(log.command->first_beat, previous_receipt_);
        if (log.taken > taken) longest_command_ = std::max(longest_command_, log.taken - taken);
      }
      previous_receipt_ = std::max(previous_receipt_, log.taken);
    }
    if (pending_ && pending_->done) {
      expect(pending_->resp == reg::kOkay, "AGING_STATUS read answered with an error");
      const Poll p{pending_->ar, pending_->finished, scan_position(pending_->data)};
      expect(polls_.empty() || p.position >= polls_.back().position, "AGING_STATUS went backwards");
      const bool now_active = active && active();
      if (now_active && was_active_) check_share(p);
      if (!now_active || !was_active_) {
        window_ = p;
        window_aged_ = aged_.size();
      }
      was_active_ = now_active;
      polls_.push_back(p);
      pending_ = nullptr;
    }
    if (!pending_ && env_.cycle() >= next_poll_) {
      pending_ = env_.axi.read(kAgingStatus);
      next_poll_ = env_.cycle() + period_;
    }
  }

  // steps made since the start of the active stretch against the least the share allows
  void check_share(const Poll& p) {
    const uint64_t per_step = step_bound();
    const uint64_t span = p.ar > window_.finished ? p.ar - window_.finished : 0;
    const uint64_t steps = p.position - window_.position;
    const uint64_t removals = aged_.size() - window_aged_;
    const uint64_t allowance = kLongestWait + removals * (4 + kRemovalCycles);
    const uint64_t least = span > allowance ? (span - allowance) / per_step : 0;
    expect(steps >= least,
           format("the scan made %llu steps from cycle %llu to %llu (position %llu to %llu) under load, the share "
                  "of one step in %llu cycles (longest command %llu) after %llu cycles of waits and removals asks "
                  "for %llu",
                  (unsigned long long)steps, (unsigned long long)window_.finished, (unsigned long long)p.ar,
                  (unsigned long long)window_.position, (unsigned long long)p.position, (unsigned long long)per_step,
                  (unsigned long long)longest_command_, (unsigned long long)allowance, (unsigned long long)least));
    share_steps_ += p.position - polls_.back().position;
    share_cycles_ += p.finished - polls_.back().finished;
  }

  std::string take_aged(const kc::Receipt& head, const std::vector<uint64_t>& beats, uint64_t cycle) {
    if (head.opcode != maint::kOpAged) return format("notice with opcode 0x%02x and beats after its header", head.opcode);
    if (head.code != rc::kOk || head.cookie != 0 || (head.info & ~3u))
      return format("AGED notice code %u cookie 0x%04x info 0x%04x", head.code, head.cookie, head.info);
    kc::EmKey key;
    if (!maint::aged_key(head, beats, key)) return "AGED notice key beats have a set padding bit";
    if (protected_.count(key_id(key))) return "AGED removed a hit or static entry: " + key_text(key);
    const kc::Location where = env_.model.locate(key);
    if (!where.found) return "AGED names a key that is not in the table: " + key_text(key);
    if (where.is_static) return "AGED removed a static entry: " + key_text(key);
    const bool placed = where.stash || where.bank >= 0;
    if (placed && static_cast<bool>(head.info & 2) != where.stash)
      return format("AGED info bit 1 is %d, the entry was %s the stash", (head.info >> 1) & 1,
                    where.stash ? "in" : "not in");
    const uint16_t next = static_cast<uint16_t>(env_.model.epoch() + 1);
    if (head.epoch != next) return format("AGED epoch %u, the last epoch was %u", head.epoch, env_.model.epoch());
    const kc::Receipt done = env_.model.command(kc::cmd_em_delete(key, 0));
    if (done.code != rc::kOk || done.epoch != head.epoch) return "the model could not delete the aged key";
    aged_[key_id(key)] = cycle;
    return "";
  }

  Env& env_;
  std::set<std::vector<uint8_t>> protected_;
  std::map<std::vector<uint8_t>, uint64_t> aged_;
  std::vector<Poll> polls_;
  AxiOpPtr pending_;
  uint64_t next_poll_ = 0, period_ = 256;
  bool was_active_ = false;
  Poll window_;
  uint64_t share_steps_ = 0, share_cycles_ = 0;
  size_t scanned_ = 0, window_aged_ = 0;
  uint64_t longest_command_ = 0, previous_receipt_ = 0;
};

// an idle entry: where it sits and the scan positions around its placement
struct Idle {
  kc::EmKey key;
  kc::Location where;
  uint64_t placed_cycle = 0;
  uint64_t placed_low = 0, placed_high = 0;
};

// a key whose first candidate bucket is empty, lies at a step of the walk in [low, high] and is not yet taken, so
// that a sparse table places it there
kc::EmKey key_at_steps(Env& env, bool wide, uint64_t low, uint64_t high, std::set<uint64_t>& taken) {
  for (int tries = 0; tries < 2000000; ++tries) {
    const kc::EmKey key = random_key(env.rng, wide);
    const auto buckets = kc::em_candidates(key, env.model.seed_a(), env.model.seed_b());
    const uint64_t step = static_cast<uint64_t>(buckets[0].bank * kc::kRows + buckets[0].row);
    if (step < low || step > high || !taken.insert(step).second) continue;
    bool empty = true;
    for (int s = 0; s < kc::kSlots; ++s)
      empty = empty && env.model.audit_em_slot((buckets[0].bank * kc::kRows + buckets[0].row) * kc::kSlots + s).kind == 0;
    if (empty) return key;
  }
  throw TestFail("no key found for the chosen scan steps");
}

// the bits of an entry, both slots of a 144-bit pair in bits 5:0
uint32_t entry_bits(Env& env, const kc::Location& where, bool wide) {
  if (where.stash) return hit_window(env, KC_HIT_WIN_STASH_MASK | static_cast<uint32_t>(where.entry)) & 7;
  const uint32_t bits = hit_window(env, row_address(where.bank, where.row));
  uint32_t out = bits >> (3 * where.slot) & 7;
  if (wide) out |= (bits >> (3 * (where.slot + 1)) & 7) << 3;
  return out;
}

// a never-hit entry that nothing moves has hit bit 0 and, as its age, the steps of its row since it was placed,
// up to 3; the ages read are added to seen
void check_saturation(Env& env, const std::vector<Idle>& keys, std::map<int, int>& seen) {
  for (const Idle& idle : keys) {
    const kc::Location where = env.model.locate(idle.key);
    expect(where.found && where.bank == idle.where.bank && where.row == idle.where.row &&
               where.slot == idle.where.slot && where.stash == idle.where.stash,
           "an idle static entry moved with no command sent");
    const uint64_t before = scan_position(env.read(kAgingStatus));
    const uint32_t bits = entry_bits(env, where, idle.key.wide && !where.stash);
    const uint64_t after = scan_position(env.read(kAgingStatus));
    const uint64_t step = static_cast<uint64_t>(location_step(where));
    const uint64_t low = std::min<uint64_t>(3, steps_of(idle.placed_high, before, step));
    const uint64_t high = std::min<uint64_t>(3, steps_of(idle.placed_low, after, step));
    const int halves = idle.key.wide && !where.stash ? 2 : 1;
    for (int h = 0; h < halves; ++h) {
      const uint32_t half = bits >> (3 * h) & 7;
      const uint32_t age = half >> 1;
      expect(!(half & 1), format("never-hit entry %s has its hit bit set (bits 0%o)", key_text(idle.key).c_str(), bits));
      expect(age >= low && age <= high,
             format("never-hit entry %s at step %llu has age %u with the scan between steps %llu and %llu, expected "
                    "%llu to %llu",
                    key_text(idle.key).c_str(), (unsigned long long)step, age, (unsigned long long)before,
                    (unsigned long long)after, (unsigned long long)low, (unsigned long long)high));
      if (low == high) ++seen[static_cast<int>(age)];
    }
  }
}

// inserts the keys one after the other and records where each landed
std::vector<Idle> place(Env& env, AgingRig& rig, const std::vector<kc::EmKey>& keys, bool is_static) {
  std::vector<Idle> placed;
  for (const auto& key : keys) {
    Idle idle;
    idle.key = key;
    idle.placed_low = scan_position(env.read(kAgingStatus));
    auto command = env.insert(key, env.rng.u32(), is_static);
    env.wait_until([&] { return env.sb.find_receipt(cookie_of(command->beats)) != nullptr; }, 200000,
                   "the receipt of an idle insert");
    expect(env.receipt_of(command).got.code == rc::kOk, "an idle insert into a sparse table was refused");
    idle.placed_cycle = env.cycle();
    idle.placed_high = scan_position(env.read(kAgingStatus));
    idle.where = env.model.locate(key);
    expect(idle.where.found, "the model lost an idle key after its insert");
    placed.push_back(idle);
  }
  (void)rig;
  return placed;
}

// cycles by which an idle entry at limit 1 must be gone: its row's next step under the share, plus the waits
uint64_t removal_bound(const AgingRig& rig, const Idle& idle) {
  const uint64_t step = static_cast<uint64_t>(location_step(idle.where));
  uint64_t distance = (step + kPass - idle.placed_high % kPass) % kPass;
  return idle.placed_cycle + kLongestWait + (distance + 1) * (rig.step_bound() + 4 + kRemovalCycles);
}

void check_removals(AgingRig& rig, const std::vector<Idle>& idle, const std::string& phase) {
  for (const Idle& i : idle) {
    expect(rig.aged(i.key), format("%s: idle entry %s was not removed", phase.c_str(), key_text(i.key).c_str()));
    const uint64_t bound = removal_bound(rig, i);
    expect(rig.aged_cycle(i.key) <= bound,
           format("%s: idle entry %s placed in cycle %llu at step %d, scan at %llu, removed in cycle %llu, the "
                  "share bound is cycle %llu",
                  phase.c_str(), key_text(i.key).c_str(), (unsigned long long)i.placed_cycle, location_step(i.where),
                  (unsigned long long)i.placed_high, (unsigned long long)rig.aged_cycle(i.key),
                  (unsigned long long)bound));
  }
}

// runs until every idle key is gone, failing at the latest bound
void wait_removals(Env& env, AgingRig& rig, const std::vector<Idle>& idle, const std::function<void()>& each_cycle,
                   const std::string& phase) {
  auto deadline = [&] {
    uint64_t last = 0;
    for (const Idle& i : idle) last = std::max(last, removal_bound(rig, i) + 2000);
    return last;
  };
  auto all_gone = [&] {
    for (const Idle& i : idle)
      if (!rig.aged(i.key)) return false;
    return true;
  };
  while (!all_gone()) {
    if (env.cycle() > deadline()) {
      std::string missing;
      for (const Idle& i : idle)
        if (!rig.aged(i.key)) missing += format(" %s (step %d)", key_text(i.key).c_str(), location_step(i.where));
      throw TestFail(format("%s: idle entries still present in cycle %llu with the scan at step %llu:", phase.c_str(),
                            (unsigned long long)env.cycle(), (unsigned long long)rig.latest()) +
                     missing);
    }
    if (each_cycle) each_cycle();
    env.step();
  }
  check_removals(rig, idle, phase);
}

void report_share(const AgingRig& rig, const std::string& phase) {
  const double rate = rig.share_steps() ? double(rig.share_cycles()) / double(rig.share_steps()) : 0.0;
  std::printf("%s: %llu steps in %llu cycles under load, %.1f cycles a step, a pass projected at %.0f cycles; "
              "longest command %llu cycles, bound %llu cycles a step\n",
              phase.c_str(), (unsigned long long)rig.share_steps(), (unsigned long long)rig.share_cycles(), rate,
              rate * kPass, (unsigned long long)rig.longest_command(), (unsigned long long)rig.step_bound());
}

// ages of never-hit static entries over five quiet passes, then idle entries under a back-to-back command stream
void aging_commands(Env& env) {
  env.start();
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
  auto traffic = default_traffic(env);
  AgingRig rig(env);

  std::vector<kc::EmKey> hot, fixed;
  for (int i = 0; i < 12; ++i) hot.push_back(pool_key(env, i % 4 == 0));
  for (int i = 0; i < 6; ++i) fixed.push_back(random_key(env.rng, i % 3 == 0));
  traffic->keys = hot;
  traffic->random_share = 0.05;
  rig.protect(hot);
  rig.protect(fixed);
  env.lookups(traffic_source(env, traffic), 0.3);
  for (const auto& k : hot) env.insert(k, env.rng.u32());
  env.wait_commands();
  const std::vector<Idle> statics = place(env, rig, fixed, true);
  for (const Idle& i : statics)
    expect(entry_bits(env, i.where, i.key.wide && !i.where.stash) == 0,
           "a new static entry does not start with hit bit 0 and age 0");

  // five passes with no command: ages 1, 2 and 3, and 3 again
  env.write(kAgingInterval, 2);
  env.write(kAgingCtrl, aging_ctrl(true, 3));
  rig.start_polling(256);
  const uint64_t start = scan_position(env.read(kAgingStatus));
  std::map<int, int> seen;
  const uint64_t quiet_end = env.cycle() + 5 * kPass * 40;
  while (rig.latest() < start + 5 * kPass) {
    expect(env.cycle() < quiet_end, format("the scan made only %llu steps in the quiet passes",
                                           (unsigned long long)(rig.latest() - start)));
    env.run(static_cast<uint64_t>(env.rng.range(1500, 4000)));
    check_saturation(env, statics, seen);
  }
  for (int age = 1; age <= 3; ++age)
    expect(seen[age] > 0, format("age %d was never read from a never-hit entry", age));
  expect(seen[3] >= 6, "age 3 was read too rarely to show that it holds");
  for (const Idle& i : statics) {
    const uint32_t bits = entry_bits(env, i.where, i.key.wide && !i.where.stash);
    expect((bits & 7) == 6, format("never-hit entry %s holds bits 0%o after five passes, expected age 3", key_text(i.key).c_str(), bits));
  }
  std::printf("aging_commands: ages read from never-hit entries: 0 x%d, 1 x%d, 2 x%d, 3 x%d\n", seen[0], seen[1],
              seen[2], seen[3]);

  // a command stream with no gap, and idle entries a few dozen steps ahead of the scan at limit 1
  env.write(kAgingInterval, kShareInterval);
  env.write(kAgingCtrl, aging_ctrl(true, 1));
  rig.interval = kShareInterval;
  const uint64_t here = scan_position(env.read(kAgingStatus)) % kPass;
  const uint64_t first = here < kPass - 200 ? here + 24 : 24;
  if (here >= kPass - 200) rig.wait_position(rig.latest() + (kPass - here), 400000, "the start of the next pass");
  std::vector<kc::EmKey> quiet_keys;
  std::set<uint64_t> taken;
  for (int i = 0; i < 8; ++i)
    quiet_keys.push_back(
        key_at_steps(env, i % 3 == 0, first, std::min<uint64_t>(first + 56, KC_AGING_ROW_STEPS - 1), taken));

  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  std::vector<kc::EmKey> churn;
  for (int i = 0; i < 200; ++i) churn.push_back(random_key(env.rng, i % 4 == 0));
  uint64_t sent = 0;
  auto keep_busy = [&] {
    while (env.cmd.pending() < 4) {
      const kc::EmKey& k = churn[env.rng.range(0, churn.size() - 1)];
      if (env.rng.chance(0.55))
        env.insert(k, env.rng.u32());
      else
        env.remove(k);
      ++sent;
    }
  };
  keep_busy();
  rig.active = [&] { return env.cmd.pending() > 0; };
  const std::vector<Idle> idle = place(env, rig, quiet_keys, false);
  const uint64_t stream_start = env.cycle();
  wait_removals(env, rig, idle, keep_busy, "back-to-back commands");
  const uint64_t stream_cycles = env.cycle() - stream_start;
  report_share(rig, "aging_commands");
  std::printf("aging_commands: %llu commands in %llu cycles while %zu idle entries aged\n", (unsigned long long)sent,
              (unsigned long long)stream_cycles, idle.size());
  expect(sent > stream_cycles / 400, "the command stream left gaps");

  rig.active = nullptr;
  env.write(kAgingCtrl, aging_ctrl(false, 1));
  env.on_cycle = nullptr;
  env.quiesce();
  const auto s = env.snapshot();
  expect(s.values[cnt::kAged] == rig.aged_count(),
         format("AGED counter %llu, %zu AGED notices", (unsigned long long)s.values[cnt::kAged], rig.aged_count()));
  for (const auto& k : hot) expect(env.model.locate(k).found, "a hit entry left the table");
  finish(env);
}

// idle entries at the end of way A's rows age out while a rehash of way A walks towards them
void aging_rehash(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  AgingRig rig(env);

  // static entries in most rows, so that the rehash drains at nearly every row, and a few hit entries
  std::vector<kc::EmKey> bulk, hot;
  for (int i = 0; i < 2400; ++i) bulk.push_back(random_key(env.rng, i % 5 == 0));
  for (int i = 0; i < 12; ++i) hot.push_back(pool_key(env, i % 4 == 0));
  rig.protect(bulk);
  rig.protect(hot);
  traffic->keys = hot;
  traffic->random_share = 0.05;
  env.lookups(traffic_source(env, traffic), 0.5);
  for (size_t i = 0; i < bulk.size(); i += 96) {
    env.send(kc::cmd_begin(false, env.next_cookie()));
    for (size_t k = i; k < std::min(bulk.size(), i + 96); ++k) env.insert(bulk[k], env.rng.u32(), true);
    env.send(kc::cmd_commit(env.next_cookie()));
    throttle(env, 64);
  }
  for (const auto& k : hot) env.insert(k, env.rng.u32());
  env.wait_commands(2000000);
  expect(env.model.em_count() == bulk.size() + hot.size(),
         format("%zu entries placed of %zu", env.model.em_count(), bulk.size() + hot.size()));

  // the scan runs quickly to bank 0 row 940, then at the share interval
  rig.start_polling(64);
  env.write(kAgingInterval, 2);
  env.write(kAgingCtrl, aging_ctrl(true, 1));
  rig.wait_position(880, 200000, "the scan to reach row 880");
  env.write(kAgingInterval, kShareInterval);
  rig.interval = kShareInterval;
  rig.wait_position(940, 200000, "the scan to reach row 940");
  const uint64_t here = rig.latest();
  expect(here < 990, format("the scan ran on to step %llu", (unsigned long long)here));
  std::vector<kc::EmKey> quiet_keys;
  std::set<uint64_t> taken;
  for (int i = 0; i < 6; ++i)
    quiet_keys.push_back(key_at_steps(env, i % 3 == 0, here + 24, std::min<uint64_t>(here + 64, 1023), taken));
  const std::vector<Idle> idle = place(env, rig, quiet_keys, false);
  for (const Idle& i : idle) {
    const auto b = kc::em_candidates(i.key, env.model.seed_a(), env.model.seed_b());
    expect(!i.where.stash && i.where.bank == 0,
           format("idle key %s placed at bank %d row %d slot %d stash %d, its first bucket bank %d row %d",
                  key_text(i.key).c_str(), i.where.bank, i.where.row, i.where.slot, i.where.stash, b[0].bank,
                  b[0].row));
  }

  // the rehash starts at row 0 and reaches these rows last
  const uint16_t cookie = env.next_cookie();
  auto start = env.send(kc::cmd_rehash(0, env.rng.u32(), cookie));
  env.wait_until([&] { return env.sb.find_receipt(cookie) != nullptr; }, 100000, "the REHASH receipt");
  expect(env.receipt_of(start).got.code == rc::kOk, "REHASH was refused");
  const uint64_t rehash_start = env.cycle();
  auto running = [&] { return !env.sb.find_notice(cookie, rc::kOk); };
  rig.active = [&] { return running() && env.model.rehash_active() && !env.model.rehash_paused(); };
  rig.rehash_rows = true;
  wait_removals(env, rig, idle, nullptr, "during the rehash");
  const uint64_t last_aged = env.cycle();
  expect(running(), format("the rehash ended before the idle entries aged (%llu cycles after its start)",
                           (unsigned long long)(last_aged - rehash_start)));
  const uint32_t status = env.read(reg::kRehashStatus);
  std::printf("aging_rehash: idle entries gone %llu cycles after the rehash started, its cursor at row %u\n",
              (unsigned long long)(last_aged - rehash_start), status & reg::kRehashCursor);
  env.wait_until([&] { return !running(); }, 2000000, "the end of the rehash");
  report_share(rig, "aging_rehash");

  rig.active = nullptr;
  env.write(kAgingCtrl, aging_ctrl(false, 1));
  env.on_cycle = nullptr;
  env.quiesce();
  const auto s = env.snapshot();
  expect(s.values[cnt::kAged] == rig.aged_count(),
         format("AGED counter %llu, %zu AGED notices", (unsigned long long)s.values[cnt::kAged], rig.aged_count()));
  finish(env);
}

// a compaction whose row write waits past the hit guard while the moved entry is looked up: every hit and age bit of
// the row must follow the moved entry, and the new key's slots stay clear
void hit_port_hold(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  const kc::Profile narrow = env.sb.profile(kNarrow);
  int rounds_held = 0;
  for (int round = 0; round < 8; ++round) {
    const auto family = same_crc_keys(random_key(env.rng, false), 16, env.rng);
    const kc::EmKey wide = forge_crc(random_key(env.rng, true), key_crc(family[0]));
    const auto buckets = kc::em_candidates(family[0], env.model.seed_a(), env.model.seed_b());
    const int bank = buckets[0].bank, row = buckets[0].row;

    // four narrow keys in each bucket, then slots 1 and 3 of the first bucket emptied
    for (const auto& k : family) env.insert(k, env.rng.u32());
    env.wait_commands();
    kc::EmKey in_slot[4];
    bool found[4] = {};
    for (const auto& k : family) {
      const kc::Location where = env.model.locate(k);
      if (!where.stash && where.bank == bank && where.row == row) {
        in_slot[where.slot] = k;
        found[where.slot] = true;
      }
    }
    expect(found[0] && found[1] && found[2] && found[3], "the family did not fill the first bucket");
    env.remove(in_slot[1]);
    env.remove(in_slot[3]);
    env.wait_commands();
    const kc::EmKey moved = in_slot[2];
    const kc::Trace plan = env.model.trial(kc::cmd_em_insert(wide, 0x5a5a00 + round, false, 0));
    expect(plan.code == rc::kOk && plan.compactions == 1 && !plan.writes.empty() &&
               plan.writes[0] == bank * kc::kRows + row,
           "the 144-bit key does not compact the first bucket");

    // a missing key that reads another row of the same sub-bank, the row's low bit kept
    kc::EmKey holder;
    for (;;) {
      holder = random_key(env.rng, false);
      bool hit = false;
      for (const auto& b : kc::em_candidates(holder, env.model.seed_a(), env.model.seed_b()))
        hit = hit || (b.bank == bank && b.row == (row ^ 2));
      if (hit) break;
    }

    // the holder in every cycle but those of a lookup of the moved entry, which come 26 to 60 cycles apart
    auto next_moved = std::make_shared<uint64_t>(env.cycle() + 30);
    env.lookups(
        [&env, narrow, moved, holder, next_moved](Rng& rng, Lookup& out) {
          const bool aim = env.cycle() >= *next_moved;
          if (aim) *next_moved = env.cycle() + rng.range(26, 60);
          out = lookup_for(kNarrow, narrow, aim ? moved : holder, rng);
          return true;
        },
        1.0);
    env.run(400);
    const auto before = env.snapshot();
    auto insert = env.insert(wide, 0x5a5a00 + round);
    env.wait_commands();
    const auto after = env.snapshot();
    expect(env.receipt_of(insert).got.code == rc::kOk, "the compacting insert was refused");
    const uint64_t stalls = after.values[cnt::kMntStalls] - before.values[cnt::kMntStalls];
    if (stalls > static_cast<uint64_t>(kLatency)) ++rounds_held;
    env.run(600);
    env.drain_lookups();
    env.run(40);

    const kc::Location moved_at = env.model.locate(moved), wide_at = env.model.locate(wide);
    expect(moved_at.bank == bank && moved_at.row == row && moved_at.slot == 1 && wide_at.bank == bank &&
               wide_at.row == row && wide_at.slot == 2,
           "the model did not compact the row as planned");
    const uint32_t bits = hit_window(env, row_address(bank, row));
    // the untouched entry was never looked up, the moved one was hit after its move, the new key never
    const uint32_t want = 0u | 1u << 3;
    std::printf("hit_port_hold round %d: bank %d row %d, %llu maintenance stall cycles, bits 0%04o\n", round, bank, row,
                (unsigned long long)stalls, bits);
    expect(bits == want,
           format("round %d: hit and age bits of bank %d row %d are 0%04o after the compaction, expected 0%04o (slot 0 "
                  "idle, slot 1 the moved entry hit, slots 2 and 3 the new key never hit); %llu stall cycles",
                  round, bank, row, bits, want, (unsigned long long)stalls));

    for (const auto& k : family)
      if (env.model.locate(k).found) env.remove(k);
    env.remove(wide);
    env.wait_commands();
  }
  expect(rounds_held >= 4, format("the lookup stream held the maintenance port past %d cycles in only %d of 8 rounds",
                                  kLatency, rounds_held));
  expect_hit_drops_flagged(env);
  finish(env);
}

// exact-match fill under lookups until the first failed insert; each insert is its own transaction, so that the
// model follows every chain as it is sent and a lookup of an entry being moved may find it in the stash
constexpr double kFillTarget = 0.90;

enum class FillMix { kNarrow, kWide, kEven };

uint64_t bucket_slots_used(const Env& env) {
  uint64_t used = 0;
  for (int i = 0; i < kc::kTableSlots; ++i) used += env.model.audit_em_slot(i).kind != 0;
  return used;
}

void em_fill(Env& env, FillMix mix, const char* name) {
  env.start();
  auto traffic = default_traffic(env);
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  env.set_watchdog(50000);
  traffic->random_share = 0.15;
  env.lookups(traffic_source(env, traffic), 0.8);

  std::map<const Command*, kc::EmKey> inserts;
  std::set<std::vector<uint8_t>> planned;
  size_t scanned = 0;
  bool failed = false;
  uint8_t failure = rc::kOk;
  std::string failure_text;
  uint64_t ok = 0;
  std::vector<kc::EmKey> after_failure;

  // receipts come in command order, so everything before the first failure is known when it shows
  auto take_receipts = [&] {
    const auto& receipts = env.sb.receipts();
    for (; scanned < receipts.size(); ++scanned) {
      const ReceiptLog& log = receipts[scanned];
      auto found = inserts.find(log.command.get());
      if (found == inserts.end()) continue;
      const kc::EmKey key = found->second;
      inserts.erase(found);
      if (failed) {
        if (log.got.code == rc::kOk) after_failure.push_back(key);
        continue;
      }
      if (log.got.code == rc::kOk) {
        ++ok;
        if (traffic->keys.size() < 4096)
          traffic->keys.push_back(key);
        else
          traffic->keys[env.rng.range(0, traffic->keys.size() - 1)] = key;
        continue;
      }
      failed = true;
      failure = log.got.code;
      failure_text = format("insert of %s answered code %u in cycle %llu", key_text(key).c_str(), log.got.code,
                            (unsigned long long)log.taken);
    }
  };

  const uint64_t start = env.cycle();
  const uint64_t accepted_start = env.pv.accepted_count();
  uint64_t sent = 0, next_report = 4096;
  while (!failed) {
    const bool wide = mix == FillMix::kWide || (mix == FillMix::kEven && env.rng.chance(0.5));
    kc::EmKey key;
    do key = random_key(env.rng, wide);
    while (!planned.insert(key_id(key)).second);
    inserts[env.insert(key, env.rng.u32()).get()] = key;
    ++sent;
    throttle(env, 12);
    take_receipts();
    if (ok >= next_report) {
      std::printf("%s: %llu entries in %llu cycles\n", name, (unsigned long long)ok,
                  (unsigned long long)(env.cycle() - start));
      std::fflush(stdout);
      next_report += 4096;
    }
    expect(sent < 2 * kc::kTableSlots, format("no failed insert after %llu inserts", (unsigned long long)sent));
  }
  env.wait_commands(2000000);
  take_receipts();
  const uint64_t cycles = env.cycle() - start;
  const double load_share = double(env.pv.accepted_count() - accepted_start) / double(cycles);

  // the load at the failure: bucket slots now, less those of the keys that went in after it
  uint64_t used = bucket_slots_used(env);
  for (const auto& key : after_failure) {
    const kc::Location where = env.model.locate(key);
    if (where.found && !where.stash) used -= key.wide ? 2 : 1;
  }
  const double load = double(used) / double(kc::kTableSlots);
  const auto& chains = env.model.chain_stats();
  env.run(2000);
  std::printf("%s: first failure %s with %llu entries, %llu bucket slots used, load factor %.2f%% (target %.0f%%), "
              "%llu cycles, lookups in %.1f%% of cycles; chains %llu, rollbacks %llu, longest %llu\n",
              name, failure_text.c_str(), (unsigned long long)ok, (unsigned long long)used, 100.0 * load,
              100.0 * kFillTarget, (unsigned long long)cycles, 100.0 * load_share, (unsigned long long)chains.chains,
              (unsigned long long)chains.rollbacks, (unsigned long long)chains.longest);
  expect(load_share >= 0.75, format("lookups in only %.1f%% of cycles", 100.0 * load_share));
  expect(failure == rc::kChainTooLong || failure == rc::kTableFull,
         format("the first failure answered code %u, not CHAIN_TOO_LONG or TABLE_FULL", failure));
  expect(load >= kFillTarget, format("load factor %.2f%% at the first failure, below the %.0f%% target", 100.0 * load,
                                     100.0 * kFillTarget));
  expect(env.sb.stats().em_hits > 10000, "too few lookups hit the filling table");
  finish(env);
}

void em_fill_top_72(Env& env) { em_fill(env, FillMix::kNarrow, "em_fill_top_72"); }
void em_fill_top_144(Env& env) { em_fill(env, FillMix::kWide, "em_fill_top_144"); }
void em_fill_top_mix(Env& env) { em_fill(env, FillMix::kEven, "em_fill_top_mix"); }

const TestRegistrar registrar{
    {"aging_commands", aging_commands, 3000000},
    {"aging_rehash", aging_rehash, 3000000},
    {"hit_port_hold", hit_port_hold, 600000},
    {"em_fill_top_72", em_fill_top_72, 40000000},
    {"em_fill_top_144", em_fill_top_144, 40000000},
    {"em_fill_top_mix", em_fill_top_mix, 40000000},
};

}  // namespace
}  // namespace tb
