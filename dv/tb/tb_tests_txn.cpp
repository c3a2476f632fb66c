#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_keys.h"
#include "tb_tables.h"
#include "tb_tests.h"

namespace tb {
namespace {

// error log, injector and probes

struct ErrLog {
  uint32_t info = 0;
  uint32_t row = 0;
};

ErrLog read_log(Env& env) { return {env.read(reg::kErrLogInfo), env.read(reg::kErrLogRow) & 0x1fff}; }

void expect_logged(Env& env, bool uncorrectable, int bank, int row, int slot, const std::string& step) {
  const ErrLog log = read_log(env);
  expect((log.info & reg::kLogValid) && !!(log.info & reg::kLogUncorrectable) == uncorrectable &&
             reg::log_table(log.info) == 0 && static_cast<int>(reg::log_bank(log.info)) == bank &&
             static_cast<int>(reg::log_slot(log.info)) == slot && static_cast<int>(log.row) == row,
         format("%s: error log 0x%08x row %u, expected %s bank %d row %d slot %d", step.c_str(), log.info, log.row,
                uncorrectable ? "uncorrectable" : "correctable", bank, row, slot));
}

void clear_errors(Env& env) {
  env.write(reg::kErrLogClear, 1);
  env.write(reg::kIrqStatus, reg::kIrqAll);
}

// the injector of the em table, armed in the block and the model between two commands
void arm_em(Env& env, int slot, bool double_bit, int bit_a, int bit_b) {
  env.wait_commands();
  env.write(reg::kErrInjBits, reg::inj_bits(bit_a, bit_b));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, slot, double_bit));
  env.model.arm_injection(0, slot, double_bit, bit_a, bit_b);
}

void expect_disarmed(Env& env, const std::string& step) {
  env.wait_commands();
  env.expect_reg(reg::kErrInjCtrl, 0, 1);
  expect(!env.model.injection_armed(), step + ": the model did not use the injection");
}

void key_lookups(Env& env, const std::vector<kc::EmKey>& keys) {
  const kc::Profile narrow = env.sb.profile(kNarrow), wide = env.sb.profile(kWide);
  env.lookups(
      [keys, narrow, wide](Rng& rng, Lookup& out) {
        const kc::EmKey& key = keys[rng.range(0, keys.size() - 1)];
        out = lookup_for(key.wide ? kWide : kNarrow, key.wide ? wide : narrow, key, rng);
        return true;
      },
      1.0);
}

// the last result of lookups of one key alone
kc::Record probe(Env& env, const kc::EmKey& key) {
  env.drain_lookups();
  kc::Record last;
  bool seen = false;
  auto saved = env.sb.on_result;
  env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
    if (saved) saved(f, r);
    last = r;
    seen = true;
  };
  key_lookups(env, {key});
  env.run(30);
  env.drain_lookups();
  env.sb.on_result = saved;
  expect(seen, "no result for a probe");
  return last;
}

struct EccDelta {
  uint64_t corrected = 0, uncorrectable = 0, lookups = 0;
};

// quiet lookups of the keys; the ecc counters must move by what the model counts
EccDelta quiet_ecc(Env& env, const std::vector<kc::EmKey>& keys, const std::string& step) {
  env.quiesce();
  const auto before = env.snapshot();
  const Tally t0 = env.sb.tally();
  key_lookups(env, keys);
  env.run(200);
  env.quiesce();
  const auto after = env.snapshot();
  const Tally t1 = env.sb.tally();
  EccDelta d;
  d.corrected = after.values[cnt::kEccCorrected] - before.values[cnt::kEccCorrected];
  d.uncorrectable = after.values[cnt::kEccUncorrectable] - before.values[cnt::kEccUncorrectable];
  d.lookups = after.values[cnt::kLookups] - before.values[cnt::kLookups];
  expect(d.corrected == t1.ecc_corrected - t0.ecc_corrected &&
             d.uncorrectable == t1.ecc_uncorrectable - t0.ecc_uncorrectable,
         format("%s: ECC counters moved by %llu/%llu over quiet lookups, the model counts %llu/%llu", step.c_str(),
                (unsigned long long)d.corrected, (unsigned long long)d.uncorrectable,
                (unsigned long long)(t1.ecc_corrected - t0.ecc_corrected),
                (unsigned long long)(t1.ecc_uncorrectable - t0.ecc_uncorrectable)));
  expect(d.lookups == t1.results - t0.results, step + ": LOOKUPS does not match the results seen");
  return d;
}

// the bank * 1024 + row that a command writes first. trial clears the flags of an open transaction in the
// model, so this is called only between transactions
int first_row(Env& env, const std::vector<uint64_t>& beats) {
  const kc::Trace t = env.model.trial(beats);
  expect(!t.writes.empty(), "the command writes no row");
  return t.writes.front();
}

// a committed key of the row other than skip
int neighbour_slot(Env& env, const std::vector<kc::EmKey>& keys, int row, int skip, kc::EmKey& out) {
  for (const auto& key : keys) {
    const kc::Location at = env.model.locate(key);
    if (at.found && !at.stash && at.bank * kc::kRows + at.row == row && at.slot != skip) {
      out = key;
      return at.slot;
    }
  }
  throw TestFail("no committed neighbour in the row");
}

void ecc_setup(Env& env) {
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 0));
  env.sb.track_ecc(true);
  env.sink.set_ready(1.0);
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
}

uint64_t counter(const Env::Snapshot& s, int k) { return s.values[k]; }

// uncorrectable rows met by the later commands of a transaction
void ecc_txn(Env& env) {
  ecc_setup(env);
  std::vector<kc::EmKey> others;
  for (int i = 0; i < 12; ++i) others.push_back(random_key(env.rng, false));
  for (int i = 0; i < 4; ++i) env.insert(others[i], 0x500 + i);
  env.wait_commands();

  for (int all_or_nothing = 1; all_or_nothing >= 0; --all_or_nothing) {
    const auto family = same_crc_keys(random_key(env.rng, false), 10, env.rng);
    for (int i = 0; i < 4; ++i) env.insert(family[i], 0x1000 * (all_or_nothing + 1) + i);
    env.wait_commands();
    std::vector<kc::EmKey> pool(family.begin(), family.end());
    pool.insert(pool.end(), others.begin(), others.end());
    key_lookups(env, pool);
    clear_errors(env);
    const auto s0 = env.snapshot();
    const uint32_t epoch0 = env.read(reg::kEpoch) & 0xffff;
    const uint32_t count0 = env.read(reg::kEmCount) & 0xffff;

    // the first write of the family insert breaks its committed neighbour
    const auto beats = kc::cmd_em_insert(family[4], 0x4444, false, env.next_cookie());
    const int row = first_row(env, beats);
    kc::EmKey victim;
    const int slot = neighbour_slot(env, family, row, -1, victim);

    env.send(kc::cmd_begin(all_or_nothing, env.next_cookie()));
    const kc::EmKey added = others[4 + 2 * (1 - all_or_nothing)];
    const kc::EmKey later = others[5 + 2 * (1 - all_or_nothing)];
    const kc::EmKey gone = others[all_or_nothing];
    auto first = env.insert(added, 0xa0a0a0);
    arm_em(env, slot, true, env.rng.range(0, 50), env.rng.range(51, 110));
    auto breaker = env.send(beats);
    expect_disarmed(env, "family insert");
    const uint32_t between = env.read(reg::kStatus);
    expect((between & reg::kStatusTxnOpen) && !(between & reg::kStatusBusy),
           format("STATUS 0x%02x between the commands of a transaction", between));

    // every later command that reads the broken row is refused
    std::vector<CommandPtr> refused = {env.remove(family[1]), env.insert(family[5], 0x5555),
                                       env.insert(family[4], 0x4445), env.remove(family[4]),
                                       env.insert(victim, 0x7777)};
    auto second = env.insert(later, 0xb0b0b0);
    auto removal = env.remove(gone);
    auto commit = env.send(kc::cmd_commit(env.next_cookie()));
    env.wait_commands();

    expect(env.receipt_of(first).got.code == rc::kOk && env.receipt_of(breaker).got.code == rc::kOk &&
               env.receipt_of(second).got.code == rc::kOk && env.receipt_of(removal).got.code == rc::kOk,
           "a command that reads no broken row failed");
    for (const auto& c : refused) {
      const auto& r = env.receipt_of(c);
      expect(r.got.code == rc::kUncorrectable && r.got.epoch == epoch0,
             format("a command needing the broken row got code %u epoch %u, expected UNCORRECTABLE at epoch %u",
                    r.got.code, r.got.epoch, epoch0));
    }
    const auto& done = env.receipt_of(commit).got;
    const uint8_t want_code = all_or_nothing ? rc::kAborted : rc::kOk;
    const uint32_t want_epoch = (epoch0 + (all_or_nothing ? 0 : 1)) & 0xffff;
    expect(done.code == want_code && done.epoch == want_epoch,
           format("COMMIT answered code %u epoch %u, expected code %u epoch %u", done.code, done.epoch, want_code,
                  want_epoch));
    env.expect_reg(reg::kEpoch, want_epoch, 0xffff);
    // three adds and one delete commit without the flag
    env.expect_reg(reg::kEmCount, all_or_nothing ? count0 : count0 + 2, 0xffff);
    expect(!(env.read(reg::kStatus) & reg::kStatusTxnOpen), "STATUS.txn_open set after the COMMIT");

    const auto s1 = env.snapshot();
    expect(counter(s1, cnt::kCommits) - counter(s0, cnt::kCommits) == (all_or_nothing ? 0u : 1u) &&
               counter(s1, cnt::kAborts) - counter(s0, cnt::kAborts) == (all_or_nothing ? 1u : 0u),
           "COMMITS or ABORTS did not count the transaction's end");
    expect(counter(s1, cnt::kReceipts + rc::kUncorrectable) - counter(s0, cnt::kReceipts + rc::kUncorrectable) ==
               refused.size(),
           "RECEIPTS[UNCORRECTABLE] does not count the refused commands");

    // the broken slot outlives the commit or the abort; the other changes follow the flag
    const uint32_t irq = env.read(reg::kIrqStatus);
    expect(irq & reg::kIrqUncorrectable, format("IRQ_STATUS 0x%02x after the double-bit flip", irq));
    expect_logged(env, true, row / kc::kRows, row % kc::kRows, slot, "broken neighbour");
    const kc::Record v = probe(env, victim);
    expect(v.em_err && !v.em_hit, format("the broken neighbour answers hit %d err %d", v.em_hit, v.em_err));
    const kc::Record a = probe(env, added);
    expect(a.em_hit == !all_or_nothing && (!a.em_hit || a.em_result == 0xa0a0a0),
           format("the key added by the transaction answers hit %d result 0x%06x", a.em_hit, a.em_result));
    const kc::Record g = probe(env, gone);
    expect(g.em_hit == !!all_or_nothing, format("the key deleted by the transaction answers hit %d", g.em_hit));
    const kc::Record n = probe(env, family[4]);
    expect(n.em_hit == !all_or_nothing && n.em_err && (!n.em_hit || n.em_result == 0x4444),
           format("the key of the breaking insert answers hit %d err %d result 0x%06x", n.em_hit, n.em_err,
                  n.em_result));
    const kc::Record f1 = probe(env, family[1]);
    expect(f1.em_err && (f1.em_hit || family[1] == victim),
           format("a family key in a clean slot answers hit %d err %d", f1.em_hit, f1.em_err));
    const auto d = quiet_ecc(env, pool, "after the transaction");
    expect(d.uncorrectable > 0 && d.corrected == 0, "no uncorrectable word counted by lookups of the family");
  }
}

// the poison rule on the rows a transaction rewrites
void ecc_neighbour(Env& env) {
  ecc_setup(env);

  // correctable neighbour written back corrected by a rewrite, uncorrectable one kept by the settle
  {
    const auto family = same_crc_keys(random_key(env.rng, false), 10, env.rng);
    for (int i = 0; i < 8; ++i) env.insert(family[i], 0x100 + i);
    env.wait_commands();
    key_lookups(env, family);
    clear_errors(env);
    const auto beats = kc::cmd_em_insert(family[8], 0x888, false, env.next_cookie());
    const int row = first_row(env, beats);
    kc::EmKey fixed, broken;
    const int fixed_slot = neighbour_slot(env, family, row, -1, fixed);
    const int broken_slot = neighbour_slot(env, family, row, fixed_slot, broken);
    const uint32_t fixed_result = env.model.locate(fixed).result;
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    arm_em(env, fixed_slot, false, env.rng.range(0, 110), 0);
    env.send(beats);
    expect_disarmed(env, "correctable flip");
    env.run(100);
    const uint32_t irq = env.read(reg::kIrqStatus);
    expect((irq & reg::kIrqCorrected) && !(irq & reg::kIrqUncorrectable),
           format("IRQ_STATUS 0x%02x with one correctable neighbour", irq));
    expect_logged(env, false, row / kc::kRows, row % kc::kRows, fixed_slot, "correctable neighbour");
    const kc::Record seen = probe(env, fixed);
    expect(seen.em_hit && !seen.em_err && seen.em_result == fixed_result,
           format("a correctable neighbour answers hit %d err %d result 0x%06x", seen.em_hit, seen.em_err,
                  seen.em_result));

    // the rewrite of the pending entry takes a double flip of the other neighbour
    arm_em(env, broken_slot, true, 5, 77);
    auto rewrite = env.insert(family[8], 0x999);
    expect_disarmed(env, "double flip");
    expect(env.receipt_of(rewrite).got.code == rc::kOk, "rewrite of the pending entry failed");
    clear_errors(env);
    env.send(kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    const auto d = quiet_ecc(env, {fixed, broken, family[8]}, "after the rewrite and the settle");
    expect(d.corrected == 0 && d.uncorrectable == d.lookups,
           format("%llu lookups of the row counted %llu corrected and %llu uncorrectable words, expected 0 and one "
                  "each",
                  (unsigned long long)d.lookups, (unsigned long long)d.corrected, (unsigned long long)d.uncorrectable));
    expect_logged(env, true, row / kc::kRows, row % kc::kRows, broken_slot, "after the settle");
    const kc::Record f = probe(env, fixed), b = probe(env, broken), n = probe(env, family[8]);
    expect(f.em_hit && f.em_err, format("corrected neighbour answers hit %d err %d", f.em_hit, f.em_err));
    expect(!b.em_hit && b.em_err, format("poisoned neighbour answers hit %d err %d", b.em_hit, b.em_err));
    expect(n.em_hit && n.em_err && n.em_result == 0x999,
           format("rewritten entry answers hit %d err %d result 0x%06x", n.em_hit, n.em_err, n.em_result));
    auto refused = env.remove(fixed);
    env.wait_commands();
    expect(env.receipt_of(refused).got.code == rc::kUncorrectable, "a delete in the poisoned row was not refused");
  }

  // both halves of a 144-bit neighbour: the correctable tail is corrected by the rewrite, the broken head stays
  {
    const auto family = same_crc_keys(random_key(env.rng, true), 6, env.rng);
    for (int i = 0; i < 4; ++i) env.insert(family[i], 0x900 + i);
    env.wait_commands();
    const auto beats = kc::cmd_em_insert(family[4], 0x944, false, env.next_cookie());
    const int row = first_row(env, beats);
    kc::EmKey pair;
    const int head = neighbour_slot(env, family, row, -1, pair);
    expect(head % 2 == 0, "a 144-bit entry does not start at an even slot");
    key_lookups(env, family);
    clear_errors(env);
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    arm_em(env, head + 1, false, env.rng.range(0, 110), 0);
    env.send(beats);
    expect_disarmed(env, "correctable tail");
    const kc::Record tail = probe(env, pair);
    expect(tail.em_hit && !tail.em_err, format("a 144-bit entry with a correctable half answers hit %d err %d",
                                                tail.em_hit, tail.em_err));
    expect_logged(env, false, row / kc::kRows, row % kc::kRows, head + 1, "correctable tail");
    arm_em(env, head, true, 30, 60);
    env.insert(family[4], 0x955);
    expect_disarmed(env, "broken head");
    env.send(kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    const auto d = quiet_ecc(env, {pair, family[4]}, "after the 144-bit rewrite");
    expect(d.corrected == 0 && d.uncorrectable == d.lookups,
           format("%llu lookups counted %llu corrected and %llu uncorrectable words, expected 0 and one each",
                  (unsigned long long)d.lookups, (unsigned long long)d.corrected, (unsigned long long)d.uncorrectable));
    const kc::Record p = probe(env, pair), n = probe(env, family[4]);
    expect(!p.em_hit && p.em_err,
           format("a 144-bit entry with a broken half answers hit %d err %d", p.em_hit, p.em_err));
    expect(n.em_hit && n.em_err && n.em_result == 0x955,
           format("the 144-bit entry beside it answers hit %d err %d result 0x%06x", n.em_hit, n.em_err, n.em_result));
  }

  // the settle of a commit and the rewrite of an abort correct a neighbour flipped inside the transaction
  for (int abort = 0; abort < 2; ++abort) {
    const auto family = same_crc_keys(random_key(env.rng, false), 6, env.rng);
    for (int i = 0; i < 4; ++i) env.insert(family[i], 0x200 + i);
    env.wait_commands();
    key_lookups(env, family);
    clear_errors(env);
    const auto beats = kc::cmd_em_insert(family[4], 0x444, false, env.next_cookie());
    const int row = first_row(env, beats);
    kc::EmKey fixed;
    const int slot = neighbour_slot(env, family, row, -1, fixed);
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    arm_em(env, slot, false, env.rng.range(0, 110), 0);
    env.send(beats);
    expect_disarmed(env, "correctable flip before the end");
    env.run(60);
    expect_logged(env, false, row / kc::kRows, row % kc::kRows, slot, "correctable before the end");
    env.send(abort ? kc::cmd_abort(env.next_cookie()) : kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    const auto d = quiet_ecc(env, {fixed, family[4]}, abort ? "after the abort" : "after the commit");
    expect(d.corrected == 0 && d.uncorrectable == 0,
           format("%s left %llu corrected and %llu uncorrectable words in %llu lookups", abort ? "ABORT" : "COMMIT",
                  (unsigned long long)d.corrected, (unsigned long long)d.uncorrectable,
                  (unsigned long long)d.lookups));
    const kc::Record n = probe(env, family[4]);
    expect(n.em_hit == !abort && !n.em_err, format("the transaction's key answers hit %d err %d", n.em_hit, n.em_err));
  }

  // a double flip inside an aborted transaction stays after the abort's rewrite
  {
    const auto family = same_crc_keys(random_key(env.rng, false), 6, env.rng);
    for (int i = 0; i < 4; ++i) env.insert(family[i], 0x300 + i);
    env.wait_commands();
    key_lookups(env, family);
    clear_errors(env);
    const auto beats = kc::cmd_em_insert(family[4], 0x555, false, env.next_cookie());
    const int row = first_row(env, beats);
    kc::EmKey broken;
    const int slot = neighbour_slot(env, family, row, -1, broken);
    env.send(kc::cmd_begin(false, env.next_cookie()));
    arm_em(env, slot, true, 1, 100);
    env.send(beats);
    expect_disarmed(env, "double flip before an abort");
    env.send(kc::cmd_abort(env.next_cookie()));
    env.wait_commands();
    const kc::Record b = probe(env, broken), n = probe(env, family[4]);
    expect(!b.em_hit && b.em_err,
           format("poisoned neighbour after the abort answers hit %d err %d", b.em_hit, b.em_err));
    expect(!n.em_hit && n.em_err, format("aborted key answers hit %d err %d", n.em_hit, n.em_err));
    const auto d = quiet_ecc(env, {broken, family[4], family[0]}, "after the aborted double flip");
    expect(d.uncorrectable == d.lookups && d.corrected == 0, "lookups of the row do not count one uncorrectable word");
    expect_logged(env, true, row / kc::kRows, row % kc::kRows, slot, "after the abort");
  }
}

// an injection armed before COMMIT or ABORT is taken by the first row write of its settle
void ecc_settle(Env& env) {
  ecc_setup(env);
  for (int round = 0; round < 4; ++round) {
    const bool abort = round & 1, double_bit = round & 2;
    const auto family = same_crc_keys(random_key(env.rng, false), 6, env.rng);
    for (int i = 0; i < 4; ++i) env.insert(family[i], 0x600 + i);
    env.wait_commands();
    const auto beats = kc::cmd_em_insert(family[4], 0x4040, false, env.next_cookie());
    const int row = first_row(env, beats);
    kc::EmKey neighbour;
    const int slot = neighbour_slot(env, family, row, -1, neighbour);
    key_lookups(env, family);
    clear_errors(env);
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    env.send(beats);
    arm_em(env, slot, double_bit, 12, double_bit ? 99 : 0);
    env.expect_reg(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, slot, double_bit), reg::kInjCtrlFields);
    env.send(abort ? kc::cmd_abort(env.next_cookie()) : kc::cmd_commit(env.next_cookie()));
    expect_disarmed(env, abort ? "ABORT" : "COMMIT");

    const kc::Record n = probe(env, neighbour), k = probe(env, family[4]);
    expect(n.em_hit == !double_bit && n.em_err == double_bit,
           format("neighbour after a %s flip at the %s answers hit %d err %d", double_bit ? "double" : "single",
                  abort ? "abort" : "commit", n.em_hit, n.em_err));
    expect(k.em_hit == !abort && k.em_err == double_bit,
           format("the transaction's key answers hit %d err %d", k.em_hit, k.em_err));
    const auto d = quiet_ecc(env, {neighbour, family[4], family[1]}, "after the settle took the injection");
    const uint64_t want_corrected = double_bit ? 0 : d.lookups, want_uncorrectable = double_bit ? d.lookups : 0;
    expect(d.corrected == want_corrected && d.uncorrectable == want_uncorrectable,
           format("%llu lookups of the row counted %llu corrected and %llu uncorrectable words",
                  (unsigned long long)d.lookups, (unsigned long long)d.corrected, (unsigned long long)d.uncorrectable));
    expect_logged(env, double_bit, row / kc::kRows, row % kc::kRows, slot, "settle injection");

    // the next command that writes the row writes the correctable slot back corrected
    if (!double_bit) {
      auto change = abort ? env.insert(family[4], 0x4141) : env.remove(family[4]);
      env.wait_commands();
      expect(env.receipt_of(change).got.code == rc::kOk, "the command rewriting the row failed");
      const kc::Location at = env.model.locate(family[4]);
      expect(abort ? at.found && !at.stash && at.bank * kc::kRows + at.row == row : !at.found,
             "the command after the settle did not write the row");
      const auto clean = quiet_ecc(env, {neighbour, family[4]}, "after the row rewrite");
      expect(clean.corrected == 0 && clean.uncorrectable == 0, "the row rewrite left an erroneous word");
    }
  }
}

// the settle writes a row logged twice once, and skips a logged row that no longer holds a pending slot, so an
// injection armed before the end lands in the first row that still holds one
void ecc_settle_order(Env& env) {
  ecc_setup(env);
  for (int round = 0; round < 4; ++round) {
    const bool abort = round & 1, emptied = round & 2;
    const auto family = same_crc_keys(random_key(env.rng, false), 10, env.rng);
    const auto buckets = kc::em_candidates(family[0], env.model.seed_a(), env.model.seed_b());
    for (int i = 0; i < 4; ++i) env.insert(family[i], 0x700 + i);
    env.wait_commands();
    for (int i = 0; i < 4; ++i) {
      const kc::Location at = env.model.locate(family[i]);
      expect(at.found && at.bank == buckets[i].bank && at.row == buckets[i].row && at.slot == 0,
             "the family did not fill slot 0 of its four buckets in order");
    }
    key_lookups(env, family);
    clear_errors(env);
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    if (emptied) {
      // bucket 0 is logged first and emptied again, bucket 1 holds the only pending entry
      env.insert(family[4], 0x4000);
      env.insert(family[5], 0x5000);
      env.remove(family[4]);
    } else {
      // five inserts go to buckets 0, 1, 2, 3 and 0 again
      for (int i = 4; i < 9; ++i) env.insert(family[i], 0x4000 + i);
    }
    arm_em(env, 0, false, env.rng.range(0, 110), 0);
    env.send(abort ? kc::cmd_abort(env.next_cookie()) : kc::cmd_commit(env.next_cookie()));
    expect_disarmed(env, abort ? "ABORT" : "COMMIT");
    env.run(100);
    const kc::Bucket& hit = buckets[emptied ? 1 : 0];
    expect_logged(env, false, hit.bank, hit.row, 0, emptied ? "row emptied before the end" : "row logged twice");
    const auto d = quiet_ecc(env, {family[0], family[1]}, "after the settle");
    expect(d.corrected == d.lookups && d.uncorrectable == 0,
           format("%llu lookups counted %llu corrected words, one each expected", (unsigned long long)d.lookups,
                  (unsigned long long)d.corrected));
    const kc::Record k = probe(env, family[emptied ? 0 : 1]);
    expect(k.em_hit && !k.em_err, format("a committed key answers hit %d err %d", k.em_hit, k.em_err));
  }
}

// transactions over every table

Flow new_flow(Env& env, uint16_t vrf) {
  Flow f;
  f.pv = random_pv(env.rng);
  f.vrf = vrf;
  f.v4 = env.rng.u32();
  f.v6 = (f.v4 << 32) | (env.rng.u64() & 0xffffffffull);
  put_route_bytes(f.pv, f.vrf, f.v6, true);
  return f;
}

// values of one generation: em result, route next hop and acl next hop all carry it with the flow index
uint32_t em_value(int flow, int generation) { return (static_cast<uint32_t>(generation) << 8) | flow; }
uint16_t hop_value(int flow, int generation) { return static_cast<uint16_t>(((generation & 0xff) << 8) | flow); }

struct Seen {
  uint32_t em = 0;
  uint16_t lpm = 0;
  uint32_t acl = 0;
  bool em_hit = false, lpm_hit = false, acl_hit = false;
  bool operator==(const Seen& o) const {
    return em == o.em && lpm == o.lpm && acl == o.acl && em_hit == o.em_hit && lpm_hit == o.lpm_hit &&
           acl_hit == o.acl_hit;
  }
};

std::vector<kc::EmKey> spread_keys(Env& env, int count, std::set<int>& rows) {
  std::vector<kc::EmKey> keys;
  while (static_cast<int>(keys.size()) < count) {
    const kc::EmKey key = random_key(env.rng, false);
    const auto c = kc::em_candidates(key, env.model.seed_a(), env.model.seed_b());
    bool clash = false;
    for (const auto& b : c) clash = clash || rows.count(b.bank * kc::kRows + b.row);
    if (clash) continue;
    for (const auto& b : c) rows.insert(b.bank * kc::kRows + b.row);
    keys.push_back(key);
  }
  return keys;
}

void txn_tables_load(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  kc::AclGroupCfg group;
  group.group = 0;
  group.wide = false;
  group.mask = random_acl_mask(env.rng, false, 5, false);
  group.bank_mask = 0xffffffffu;
  group.seed = env.rng.u32();
  env.send(kc::cmd_acl_group(group, env.next_cookie()));
  env.wait_commands();

  constexpr int kFlows = 16;
  std::vector<Flow> flows;
  for (int i = 0; i < kFlows; ++i) flows.push_back(new_flow(env, static_cast<uint16_t>(0x200 + (i % 8))));
  std::map<std::array<uint8_t, 64>, int> flow_of;
  for (int i = 0; i < kFlows; ++i) flow_of[flows[i].pv.bytes] = i;
  t->flows = flows;
  t->flow_profiles = {kMerge, kMerge + 1, kMerge + 2, kMerge + 3};
  t->route_share = 0.0;
  t->flow_share = 1.0;
  t->random_share = 0.05;

  // every result of a flow under one epoch is the same
  std::map<std::pair<int, uint16_t>, Seen> seen;
  uint64_t flow_results = 0;
  env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
    auto it = flow_of.find(f.lookup.pv.bytes);
    if (it == flow_of.end() || r.init_miss) return;
    ++flow_results;
    Seen s;
    s.em_hit = r.em_hit;
    s.em = r.em_result;
    s.lpm_hit = r.lpm_hit;
    s.lpm = r.lpm_nexthop;
    s.acl_hit = r.acl_hit;
    s.acl = r.acl_action;
    auto key = std::make_pair(it->second, r.epoch);
    auto known = seen.find(key);
    if (known == seen.end())
      seen[key] = s;
    else if (!(known->second == s))
      throw TestFail(format("flow %d gave two answers under epoch %u", it->second, r.epoch));
  };

  auto em_key_of = [&](int i) { return key_from_pv(env.sb.profile(kMerge), flows[i].pv); };
  auto route = [&](int i, int generation) {
    return make_route(false, flows[i].vrf, 32, flows[i].v4, hop_value(i, generation));
  };
  auto rule = [&](int i, int generation) {
    return rule_for(probe_key(env, flows[i].pv, false), group.mask, false, 10, static_cast<uint16_t>(100 + i),
                    kc::acl_action(kc::kPermit, false, 0, hop_value(i, generation)));
  };
  // one generation over every flow and table, in a shuffled order
  auto rewrite_all = [&](int generation, std::vector<CommandPtr>& sent) {
    std::vector<std::pair<int, int>> order;
    for (int i = 0; i < kFlows; ++i)
      for (int table = 0; table < 3; ++table) order.push_back({i, table});
    for (size_t k = order.size(); k > 1; --k) std::swap(order[k - 1], order[env.rng.range(0, k - 1)]);
    for (const auto& [i, table] : order) {
      // some entries are deleted first or pass through another value inside the transaction
      const bool remove = generation > 1 && env.rng.chance(0.25);
      const bool interim = env.rng.chance(0.25);
      for (int step = 0; step < 3; ++step) {
        if ((step == 0 && !remove) || (step == 1 && !interim)) continue;
        const uint16_t cookie = env.next_cookie();
        std::vector<uint64_t> beats;
        if (table == 0) {
          const uint32_t value = em_value(i, generation) ^ (step == 1 ? 0x800000u : 0u);
          beats = step == 0 ? kc::cmd_em_delete(em_key_of(i), cookie)
                            : kc::cmd_em_insert(em_key_of(i), value, false, cookie);
        }
        if (table == 1) {
          kc::Route r = route(i, generation);
          r.nexthop ^= step == 1 ? 0x8000 : 0;
          beats = step == 0 ? kc::cmd_lpm_delete(r, cookie) : kc::cmd_lpm_insert(r, cookie);
        }
        if (table == 2) {
          kc::AclRule a = rule(i, generation);
          if (step == 1) a.action = kc::acl_action(kc::kDeny, true, 1, hop_value(i, generation));
          beats = step == 0 ? kc::cmd_acl_delete(a, cookie) : kc::cmd_acl_insert(a, cookie);
        }
        sent.push_back(env.send(beats));
        throttle(env, 24);
      }
    }
  };

  // generations whose every command was applied, by the epoch of their commit
  std::map<uint16_t, int> complete;
  std::set<int> rows;
  int generation = 1;
  int aborted = 0, too_large = 0;
  // kinds: 0 commit, 1 abort, 2 a failed command, 3 all-or-nothing commit, 4 past the log, 5 past the log and abort
  std::vector<std::pair<int, bool>> plan = {{0, false}, {1, true}, {2, true},  {2, false},
                                            {3, true},  {4, true}, {4, false}, {5, false}};
  for (int extra = 0; extra < 7; ++extra) plan.push_back({env.rng.range(0, 3), env.rng.chance(0.5)});
  for (size_t round = 0; round < plan.size(); ++round, ++generation) {
    const int kind = plan[round].first;
    const bool all_or_nothing = kind == 3 || plan[round].second;
    const uint32_t epoch0 = env.read(reg::kEpoch) & 0xffff;
    std::vector<CommandPtr> sent;
    env.send(kc::cmd_begin(all_or_nothing, env.next_cookie()));
    if (kind >= 4) {
      // the flows first, then more one-row inserts than the log holds
      rewrite_all(generation, sent);
      for (const auto& key : spread_keys(env, 260, rows)) {
        env.insert(key, env.rng.u32());
        throttle(env, 40);
      }
      ++too_large;
    } else {
      rewrite_all(generation, sent);
    }
    // an absent route fails, which aborts an all-or-nothing transaction at its commit
    CommandPtr failing;
    if (kind == 2)
      failing = env.send(kc::cmd_lpm_delete(make_route(false, 0x2ff, 24, env.rng.u32(), 0), env.next_cookie()));
    const bool abort = kind == 1 || kind == 5;
    CommandPtr end = env.send(abort ? kc::cmd_abort(env.next_cookie()) : kc::cmd_commit(env.next_cookie()));
    env.wait_commands();
    bool all_ok = true;
    for (const auto& c : sent) all_ok = all_ok && env.receipt_of(c).got.code == rc::kOk;
    const auto& r = env.receipt_of(end).got;
    if (failing)
      expect(env.receipt_of(failing).got.code == rc::kNotFound, "LPM_DELETE of an absent route was not refused");
    if (abort) {
      ++aborted;
      expect(r.code == rc::kOk && r.epoch == epoch0, format("ABORT answered code %u epoch %u", r.code, r.epoch));
    } else if (kind == 2 || kind == 4) {
      if (all_or_nothing) {
        expect(r.code == rc::kAborted && r.epoch == epoch0,
               format("all-or-nothing COMMIT after a failed command answered code %u epoch %u", r.code, r.epoch));
        ++aborted;
      } else {
        expect(r.code == rc::kOk && r.epoch == ((epoch0 + 1) & 0xffff),
               format("COMMIT after a failed command answered code %u epoch %u", r.code, r.epoch));
      }
    } else {
      expect(all_ok, format("a command of generation %d failed", generation));
      expect(r.code == rc::kOk && r.epoch == ((epoch0 + 1) & 0xffff),
             format("COMMIT answered code %u epoch %u, expected OK at %u", r.code, r.epoch, (epoch0 + 1) & 0xffff));
    }
    if (r.code == rc::kOk && r.epoch != epoch0 && all_ok) complete[r.epoch] = generation;
    env.run(env.rng.range(30, 120));
  }
  env.wait_commands();
  env.run(200);
  expect(count_code(env, rc::kTxnTooLarge) >= static_cast<size_t>(too_large) * 4,
         "the oversized transactions got too few TXN_TOO_LARGE receipts");

  // a flow answer under the epoch of a complete generation carries that generation in every table
  size_t checked = 0;
  for (const auto& [key, s] : seen) {
    const auto it = complete.find(key.second);
    if (it == complete.end()) continue;
    const int i = key.first, g = it->second;
    const uint32_t want_acl = kc::acl_action(kc::kPermit, false, 0, hop_value(i, g)) & 0xffffff;
    expect(s.em_hit && s.em == em_value(i, g) && s.lpm_hit && s.lpm == hop_value(i, g) && s.acl_hit &&
               s.acl == want_acl,
           format("flow %d under epoch %u: em %d 0x%06x, lpm %d 0x%04x, acl %d 0x%06x, expected generation %d", i,
                  key.second, s.em_hit, s.em, s.lpm_hit, s.lpm, s.acl_hit, s.acl, g));
    ++checked;
  }
  expect(checked >= 50, format("only %zu flow answers fell under complete generations", checked));
  expect(aborted >= 2, "too few transactions were aborted");
  std::printf("flow results %llu, answers checked per generation %zu, aborted %d, oversized %d\n",
              (unsigned long long)flow_results, checked, aborted, too_large);
}

// reset inside a transaction, and accesses in the first cycle after reset and after the sweep
void reset_first_cycle(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> keys;
  for (int i = 0; i < 12; ++i) keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = keys;
  env.lookups(traffic_source(env, traffic), 1.0);
  for (int i = 0; i < 4; ++i) env.insert(keys[i], 0x100 + i);
  env.wait_commands();

  for (int round = 0; round < 3; ++round) {
    // the reset comes with a command half sent, while the commit drains, or with the receipt queue full and again
    // during the sweep
    env.cmd.set_timing(0.2, 4, 0.5, 3);
    env.send(kc::cmd_begin(env.rng.chance(0.5), env.next_cookie()));
    for (int i = 4; i < 8; ++i) env.insert(keys[i], 0x200 + i);
    env.remove(keys[0]);
    env.wait_commands();
    expect(env.read(reg::kStatus) & reg::kStatusTxnOpen, "STATUS.txn_open clear inside a transaction");
    if (round == 0) {
      for (int i = 8; i < 12; ++i) env.insert(keys[i], 0x300 + i);
      env.wait_until([&] { return env.cmd.mid_command(); }, 20000, "a command half sent");
    } else if (round == 1) {
      auto commit = env.send(kc::cmd_commit(env.next_cookie()));
      env.wait_until([&] { return commit->last_beat != kNever; }, 20000, "the COMMIT taken");
      env.run(2);
      const auto draining = env.wait_op(env.axi.read(reg::kStatus), 64, "a STATUS read while the COMMIT drains");
      expect(env.sb.receipts_outstanding() > 0, "the COMMIT answered before the reset");
      expect(!(draining->data & reg::kStatusTxnOpen) && (draining->data & reg::kStatusBusy),
             format("STATUS 0x%02x while the COMMIT drains", draining->data));
      env.run(env.rng.range(0, 6));
    } else {
      env.sink.hold(true);
      env.cmd.set_timing(0.0, 1, 0.0, 1);
      for (int i = 0; i < 80; ++i) env.insert(random_key(env.rng, false), i);
      uint64_t last_beats = env.cmd.beats_accepted(), still = 0;
      env.wait_until(
          [&] {
            if (env.cmd.beats_accepted() != last_beats) {
              last_beats = env.cmd.beats_accepted();
              still = 0;
            }
            return ++still > 300;
          },
          30000, "the command stream to stall");
      expect(env.read(reg::kStatus) & reg::kStatusRcptFull, "STATUS.rcpt_full clear with the receipt stream held");
    }
    env.axi.read(reg::kEmCount);
    env.axi.write(reg::kIrqMask, 0x1f);
    env.assert_reset();
    env.sink.hold(false);
    env.run(env.rng.range(1, 5));
    if (round == 2) {
      // a second reset cuts the sweep short
      env.release_reset();
      env.run(env.rng.range(100, 3000));
      env.assert_reset();
      env.run(env.rng.range(1, 5));
    }

    // offered in the first cycle after rst_n rises
    env.axi.set_timing(1.0, 0, 0);
    env.cmd.set_timing(0.0, 1, 0.0, 1);
    const auto status = env.axi.read(reg::kStatus);
    const auto stray = env.send(kc::cmd_commit(env.next_cookie()));
    const uint64_t ignored = env.pv.ignored();
    const uint64_t accepted = env.pv.accepted_count();
    env.release_reset();
    env.step();
    const uint64_t rise = env.clock().rise_cycle();
    expect(rise + 1 == env.cycle(), "rst_n did not rise in the cycle after the release");
    expect(env.pv.ignored() == ignored + 1 && env.pv.accepted_count() == accepted,
           "the parse vector offered as rst_n rose was not ignored");
    env.wait_op(status, 64, "the STATUS read offered as rst_n rose");
    expect(status->ar >= rise + 2, "the STATUS read was taken before the reset synchronizer released");
    expect((status->data & (reg::kStatusInitDone | reg::kStatusTxnOpen | reg::kStatusBusy)) == 0,
           format("STATUS 0x%02x read during the sweep after a reset inside a transaction", status->data));

    // the first cycle after the sweep
    const uint64_t end = env.clock().sweep_end();
    env.run(end - 20 - env.cycle());
    expect(stray->first_beat == kNever, "a command was taken during the sweep");
    uint64_t after_sweep = 0;
    env.sb.on_result = [&](const InFlight& f, const kc::Record& r) {
      if (f.accepted < end) return;
      if (r.init_miss)
        throw TestFail(format("init_miss from a vector accepted in cycle %llu, the sweep ends in cycle %llu",
                              (unsigned long long)f.accepted, (unsigned long long)end));
      after_sweep += f.accepted == end;
    };
    env.wait_until([&] { return env.cycle() == end; }, 100, "the first cycle after the sweep");
    const kc::EmKey fresh = random_key(env.rng, false);
    const auto epoch = env.axi.read(reg::kEpoch);
    const auto mask = env.axi.write(reg::kIrqMask, reg::kIrqInitDone | reg::kIrqBadCommand);
    const auto insert = env.insert(fresh, 0x5a5a5a);
    env.run(40);
    env.wait_commands();
    env.wait_until([&] { return epoch->done && mask->done; }, 200, "the register accesses after the sweep");
    constexpr uint64_t kSlack = 2;
    expect(stray->first_beat + kSlack >= end && stray->first_beat <= end + kSlack,
           format("the COMMIT held over the sweep was taken in cycle %llu, the sweep ends in cycle %llu",
                  (unsigned long long)stray->first_beat, (unsigned long long)end));
    expect(epoch->ar <= end + kSlack && mask->accepted() <= end + kSlack && epoch->ar + kSlack >= end,
           format("EPOCH read taken in cycle %llu and IRQ_MASK write in cycle %llu, the sweep ends in cycle %llu",
                  (unsigned long long)epoch->ar, (unsigned long long)mask->accepted(), (unsigned long long)end));
    expect(insert->first_beat <= end + 8, format("the insert offered at the sweep end waited until cycle %llu",
                                                  (unsigned long long)insert->first_beat));
    expect(epoch->data == 0, format("EPOCH read %u after reset", epoch->data));
    expect(after_sweep == 1, "no vector was accepted in the first cycle after the sweep");
    env.sb.on_result = nullptr;
    const auto& bad = env.receipt_of(stray).got;
    expect(bad.code == rc::kBadCommand && bad.epoch == 0,
           format("COMMIT after a reset inside a transaction answered code %u epoch %u", bad.code, bad.epoch));
    const auto& ok = env.receipt_of(insert).got;
    expect(ok.code == rc::kOk && ok.epoch == 1, format("first insert answered code %u epoch %u", ok.code, ok.epoch));

    // registers and counters start from reset
    env.run(4);
    expect(env.top().irq == 1, "irq low with init-done and BAD_COMMAND set and unmasked");
    env.expect_reg(reg::kIrqStatus, reg::kIrqInitDone | reg::kIrqBadCommand, reg::kIrqAll);
    env.expect_reg(reg::kIrqMask, reg::kIrqInitDone | reg::kIrqBadCommand, reg::kIrqAll);
    env.expect_reg(reg::kEpoch, 1, 0xffff);
    env.expect_reg(reg::kEmCount, 1, 0xffff);
    env.expect_reg(reg::kStatus, reg::kStatusInitDone | reg::kStatusCmdEmpty,
                   reg::kStatusInitDone | reg::kStatusBusy | reg::kStatusTxnOpen | reg::kStatusCmdEmpty |
                       reg::kStatusRcptFull);
    const auto s = env.snapshot();
    expect(s.values[cnt::kCommands] == 2 && s.values[cnt::kCommits] == 1 && s.values[cnt::kAborts] == 0 &&
               s.values[cnt::kReceipts + rc::kBadCommand] == 1 && s.values[cnt::kReceipts + rc::kOk] == 1,
           format("counters after reset: COMMANDS %llu COMMITS %llu ABORTS %llu BAD %llu OK %llu",
                  (unsigned long long)s.values[cnt::kCommands], (unsigned long long)s.values[cnt::kCommits],
                  (unsigned long long)s.values[cnt::kAborts],
                  (unsigned long long)s.values[cnt::kReceipts + rc::kBadCommand],
                  (unsigned long long)s.values[cnt::kReceipts + rc::kOk]));
    env.write(reg::kIrqStatus, reg::kIrqAll);
    env.write(reg::kIrqMask, 0);

    // nothing of the interrupted transaction came back
    auto again = default_traffic(env);
    traffic->narrow_profiles = again->narrow_profiles;
    traffic->wide_profiles = again->wide_profiles;
    traffic->other_profiles = again->other_profiles;
    traffic->keys = keys;
    traffic->keys.push_back(fresh);
    env.default_timing();
    const uint64_t hits = env.sb.stats().em_hits;
    env.run(300);
    expect(env.sb.stats().em_hits > hits, "the insert after the sweep is not found");
    for (int i = 0; i < 4; ++i) env.insert(keys[i], 0x400 + i);
    env.wait_commands();
    env.run(100);
  }
}

// malformed commands of every opcode inside transactions, with the receipt queue held full
void txn_malformed(Env& env) {
  env.start();
  auto traffic = default_traffic(env);
  std::vector<kc::EmKey> keys;
  for (int i = 0; i < 48; ++i) keys.push_back(random_key(env.rng, i & 1));
  traffic->keys = keys;
  env.lookups(traffic_source(env, traffic), 1.0);
  for (int i = 0; i < 6; ++i) env.insert(keys[i], 0x100 + i);
  env.wait_commands();
  env.cmd.set_timing(0.0, 1, 0.0, 1);

  auto cut = [](std::vector<uint64_t> beats) {
    beats.pop_back();
    return beats;
  };
  auto pad = [&env](std::vector<uint64_t> beats) {
    beats.push_back(env.rng.u64());
    return beats;
  };
  for (int all_or_nothing = 1; all_or_nothing >= 0; --all_or_nothing) {
    const kc::EmKey key = random_key(env.rng, env.rng.chance(0.5));
    const kc::Route route = make_route(false, 1, 24, env.rng.u32(), 5);
    kc::AclRule rule;
    rule.wide = env.rng.chance(0.5);
    rule.mask[0] = 0xff00;
    kc::AclGroupCfg group;
    group.group = 3;
    group.bank_mask = 0xf;
    std::vector<std::vector<uint64_t>> bad = {
        pad(kc::cmd_begin(true, env.next_cookie())),
        kc::cmd_begin(false, env.next_cookie()),
        pad(kc::cmd_commit(env.next_cookie())),
        pad(kc::cmd_abort(env.next_cookie())),
        cut(kc::cmd_em_insert(key, 1, false, env.next_cookie())),
        pad(kc::cmd_em_delete(key, env.next_cookie())),
        cut(kc::cmd_lpm_insert(route, env.next_cookie())),
        pad(kc::cmd_lpm_delete(route, env.next_cookie())),
        cut(kc::cmd_acl_insert(rule, env.next_cookie())),
        pad(kc::cmd_acl_delete(rule, env.next_cookie())),
        cut(kc::cmd_acl_group(group, env.next_cookie())),
        pad(kc::cmd_rehash(env.rng.range(0, 1), env.rng.u32(), env.next_cookie())),
        pad(kc::cmd_set_split(6000, env.next_cookie())),
        {header(0x05, 0, env.next_cookie(), env.rng.u32())},
        {header(0x33, 1, env.next_cookie(), 0)},
    };
    for (size_t i = bad.size(); i > 1; --i) std::swap(bad[i - 1], bad[env.rng.range(0, i - 1)]);

    const uint32_t epoch0 = env.read(reg::kEpoch) & 0xffff;
    const uint32_t count0 = env.read(reg::kEmCount) & 0xffff;
    env.write(reg::kIrqStatus, reg::kIrqAll);
    env.sink.hold(true);
    const size_t received = env.sb.receipts().size();
    env.send(kc::cmd_begin(all_or_nothing, env.next_cookie()));
    std::vector<CommandPtr> wrong, good;
    size_t next = 0;
    const int base = all_or_nothing ? 6 : 27;
    for (int i = 0; i < 21; ++i) {
      good.push_back(env.insert(keys[base + i], 0x2000 + i));
      for (int k = 0; k < 2 && next < bad.size(); ++k) wrong.push_back(env.send(bad[next++]));
      for (int k = 0; k < 4; ++k) good.push_back(env.insert(keys[env.rng.range(0, 5)], env.rng.u32()));
    }
    auto commit = env.send(kc::cmd_commit(env.next_cookie()));

    // the stream stops once the receipt queue is full, before the commit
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
    expect(env.cmd.busy() && commit->last_beat == kNever, "every command was taken with the receipt stream held");
    expect(env.sb.receipts().size() == received, "a receipt was taken while tready was low");
    const uint32_t status = env.read(reg::kStatus);
    expect((status & reg::kStatusRcptFull) && (status & reg::kStatusTxnOpen),
           format("STATUS 0x%02x with the receipt queue full inside a transaction", status));
    env.expect_reg(reg::kEpoch, epoch0, 0xffff);
    env.sink.hold(false);
    env.sink.set_ready(0.5);
    env.wait_commands();

    for (const auto& c : wrong) {
      const auto& r = env.receipt_of(c).got;
      expect(r.code == rc::kBadCommand && r.epoch == epoch0 && r.cookie == cookie_of(c->beats),
             format("a malformed command 0x%016llx answered code %u epoch %u", (unsigned long long)c->beats[0],
                    r.code, r.epoch));
    }
    for (const auto& c : good)
      expect(env.receipt_of(c).got.code == rc::kOk, "a well-formed command inside the transaction failed");
    const auto& end = env.receipt_of(commit).got;
    const uint32_t want_epoch = all_or_nothing ? epoch0 : (epoch0 + 1) & 0xffff;
    expect(end.code == (all_or_nothing ? rc::kAborted : rc::kOk) && end.epoch == want_epoch,
           format("COMMIT after malformed commands answered code %u epoch %u", end.code, end.epoch));
    env.expect_reg(reg::kEmCount, all_or_nothing ? count0 : count0 + 21, 0xffff);
    env.expect_reg(reg::kIrqStatus, reg::kIrqBadCommand, reg::kIrqBadCommand);
    expect(env.sb.receipts().size() == received + good.size() + wrong.size() + 2, "receipts lost");
    env.sink.set_ready(0.8);
    traffic->keys = keys;
    env.run(200);
  }
}

// log rows of modifies in each table, measured by the one-row inserts that still fit behind them
void txn_log_rows(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  kc::AclGroupCfg group;
  group.group = 0;
  group.wide = false;
  group.mask = random_acl_mask(env.rng, false, 5, false);
  group.bank_mask = 0xffffffffu;
  group.seed = env.rng.u32();
  env.send(kc::cmd_acl_group(group, env.next_cookie()));
  env.wait_commands();
  constexpr int kFlows = 16, kVrfs = 8;
  std::vector<Flow> flows;
  for (int i = 0; i < kFlows; ++i) flows.push_back(new_flow(env, static_cast<uint16_t>(0x200 + (i % kVrfs))));
  t->flows = flows;
  t->flow_profiles = {kMerge, kMerge + 3};
  t->route_share = 0.0;
  t->flow_share = 1.0;

  std::set<int> rows;
  const char* names[] = {"em", "lpm", "acl"};
  for (int table = 0; table < 3; ++table) {
    for (int pass = 0; pass < 2; ++pass) {
      env.send(kc::cmd_begin(false, env.next_cookie()));
      for (int i = 0; i < kFlows; ++i) {
        const uint16_t value = static_cast<uint16_t>(0x100 * (pass + 1) + i);
        if (table == 0)
          env.send(kc::cmd_em_insert(key_from_pv(env.sb.profile(kMerge), flows[i].pv), value, false,
                                     env.next_cookie()));
        if (table == 1)
          env.send(kc::cmd_lpm_insert(make_route(false, flows[i].vrf, 32, flows[i].v4, value), env.next_cookie()));
        if (table == 2)
          env.send(kc::cmd_acl_insert(rule_for(probe_key(env, flows[i].pv, false), group.mask, false, 10,
                                               static_cast<uint16_t>(100 + i), value),
                                      env.next_cookie()));
      }
      env.wait_commands();
      const auto model_rows = env.model.log_rows();

      // the second pass modifies every entry of the first, then fills the log
      int fitted = 0;
      if (pass == 1) {
        for (const auto& key : spread_keys(env, 260, rows)) {
          auto command = env.insert(key, static_cast<uint32_t>(fitted));
          env.wait_commands();
          if (env.receipt_of(command).got.code != rc::kOk) break;
          ++fitted;
        }
        const int used = 256 - fitted;
        std::printf("%s modifies: %d log rows, the model allows %d..%d\n", names[table], used, model_rows.first,
                    model_rows.second);
        expect(used >= model_rows.first && used <= model_rows.second,
               format("%s modifies took %d log rows, the model allows %d..%d", names[table], used, model_rows.first,
                      model_rows.second));
        // two routes of a vrf share its bucket row, which is logged once
        if (table == 1)
          expect(used >= 1 && used <= kFlows, format("16 IPv4 route modifies took %d log rows", used));
      }
      env.send(kc::cmd_commit(env.next_cookie()));
      env.wait_commands();
    }
  }
}

const TestRegistrar registrar{
    {"ecc_txn", ecc_txn, 200000},
    {"ecc_neighbour", ecc_neighbour, 200000},
    {"ecc_settle", ecc_settle, 200000},
    {"ecc_settle_order", ecc_settle_order, 200000},
    {"txn_tables_load", txn_tables_load, 600000},
    {"reset_first_cycle", reset_first_cycle, 300000},
    {"txn_malformed", txn_malformed, 200000},
    {"txn_log_rows", txn_log_rows, 400000},
};

}  // namespace
}  // namespace tb
