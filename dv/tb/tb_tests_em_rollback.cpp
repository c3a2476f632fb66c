#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "tb_backdoor.h"
#include "tb_common.h"
#include "tb_keys.h"
#include "tb_maint_model.h"
#include "tb_tests.h"

namespace tb {
namespace {

struct Options {
  bool wide = false;
  bool txn = false;
  int bound = 3;
  // 0 picks a move in the middle of the chain
  int move = 1;
  bool stash_full = false;
};

Options with_plusargs(Options o) {
  o.wide = plusarg_long("wide", o.wide) != 0;
  o.txn = plusarg_long("txn", o.txn) != 0;
  o.bound = static_cast<int>(plusarg_long("bound", o.bound));
  o.move = static_cast<int>(plusarg_long("move", o.move));
  o.stash_full = plusarg_long("stash_full", o.stash_full) != 0;
  return o;
}

constexpr int kInjectNothing = 15;
// stash entries that step 1 may take, so that the new key and the inserts that move the lfsr on find one free
constexpr int kStashKept = 40;

int slot_index(int bank, int row, int slot) { return (bank * kc::kRows + row) * kc::kSlots + slot; }

std::string key_text(const kc::EmKey& key) {
  std::string text;
  for (int i = 0; i < key_bytes(key.wide); ++i) text += format("%02x", key.bytes[i]);
  return text;
}

// a key whose row is row_a in way A and row_b in way B; its banks follow from the other bits of the mix
kc::EmKey key_in_rows(Env& env, bool wide, int row_a, int row_b) {
  const uint32_t seed_a = env.model.seed_a(), seed_b = env.model.seed_b();
  for (int tries = 0; tries < (1 << 20); ++tries) {
    const uint32_t crc = unmix((env.rng.u32() << 10) | static_cast<uint32_t>(row_a)) ^ seed_a;
    if (static_cast<int>(kc::hash_mix(crc ^ seed_b) & 0x3ff) != row_b) continue;
    const kc::EmKey key = forge_crc(random_key(env.rng, wide), crc);
    const auto c = kc::em_candidates(key, seed_a, seed_b);
    expect(c[0].row == row_a && c[1].row == row_a && c[2].row == row_b && c[3].row == row_b,
           "a forged key has other rows");
    return key;
  }
  throw TestFail("no crc gives both rows");
}

struct Case {
  Options options;
  int row_a = 0, row_b = 0;
  std::vector<kc::EmKey> keys;
  kc::EmKey new_key;
  kc::Trace plan;
  int move = 0;
  kc::Location target;
  int bit_a = 0, bit_b = 0;
  maint::AuditResult audit_a, audit_b;
  std::vector<EmBackdoor::Word> words_before;
};

// rows in use: way A banks at row_a and way B banks at row_b
bool in_rows(const Case& c, int bank, int row) { return row == (bank < 4 ? c.row_a : c.row_b); }

int bucket_slots_used(Env& env, const Case& c) {
  int used = 0;
  for (int bank = 0; bank < kc::kBanks; ++bank)
    for (int slot = 0; slot < kc::kSlots; ++slot)
      used += env.model.audit_em_slot(slot_index(bank, bank < 4 ? c.row_a : c.row_b, slot)).kind != 0;
  return used;
}

int stash_used(Env& env, const Case& c) {
  int used = 0;
  for (const auto& key : c.keys) used += env.model.locate(key).stash;
  return used;
}

void pool_lookups(Env& env, std::shared_ptr<std::vector<kc::EmKey>> pool, double load) {
  env.lookups(
      [&env, pool](Rng& rng, Lookup& out) {
        if (pool->empty()) return false;
        const kc::EmKey& key = (*pool)[rng.range(0, pool->size() - 1)];
        const int index = key.wide ? kWide : kNarrow;
        out = lookup_for(index, env.sb.profile(index), key, rng);
        return true;
      },
      load);
}

CommandPtr send_alone(Env& env, std::vector<uint64_t> beats, uint8_t code, const std::string& what) {
  auto command = env.send(std::move(beats));
  env.wait_commands();
  const auto& r = env.receipt_of(command);
  expect(r.got.code == code,
         format("%s answered %s, expected %s", what.c_str(), code_name(r.got.code), code_name(code)));
  return command;
}

// step 1: the eight buckets filled one insert at a time, keys without room in the stash
void fill(Env& env, Case& c, std::shared_ptr<std::vector<kc::EmKey>> pool) {
  set_cuckoo_bound(env, 0);
  const int slots = kc::kBanks * kc::kSlots;
  for (int tries = 0; bucket_slots_used(env, c) < slots; ++tries) {
    expect(tries < 4000, format("the buckets hold %d slots after 4000 keys", bucket_slots_used(env, c)));
    const kc::EmKey key = key_in_rows(env, c.options.wide, c.row_a, c.row_b);
    if (env.model.locate(key).found) continue;
    const kc::Trace t = env.model.trial(kc::cmd_em_insert(key, 1, false, 0));
    if (t.writes.empty() && stash_used(env, c) >= kStashKept) continue;
    send_alone(env, kc::cmd_em_insert(key, env.rng.u32(), env.rng.chance(0.2), env.next_cookie()), rc::kOk,
               "an insert of step 1");
    c.keys.push_back(key);
    pool->push_back(key);
  }
  while (c.options.stash_full && stash_used(env, c) < kc::kStashOverflow) {
    const kc::EmKey key = key_in_rows(env, c.options.wide, c.row_a, c.row_b);
    if (env.model.locate(key).found) continue;
    send_alone(env, kc::cmd_em_insert(key, env.rng.u32(), env.rng.chance(0.2), env.next_cookie()), rc::kOk,
               "an insert into the stash");
    c.keys.push_back(key);
    pool->push_back(key);
  }
  expect(env.model.chain_stats().chains == 0 && env.model.lfsr() == kc::kLfsrReset,
         "a chain ran while the rows filled");
}

// the new key of step 3 and the move, with a chain that rolls back at the bound. The entries displaced up to the
// move are all different, so the model's list names them in order, and no later row write of the chain goes to the
// move's row, so that only the rollback writes over the bad word. Without a move given, one in the middle of the
// chain is taken.
bool plan_chain(Env& env, Case& c) {
  const int bound = c.options.bound;
  const uint8_t code = c.options.stash_full ? rc::kChainTooLong : rc::kOk;
  std::vector<int> moves;
  if (c.options.move)
    moves.push_back(c.options.move);
  else
    for (int m = std::max(1, (bound - 1) / 2); m <= std::min(bound - 1, bound / 2 + 1); ++m) moves.push_back(m);
  for (int tries = 0; tries < 400; ++tries) {
    const kc::EmKey key = key_in_rows(env, c.options.wide, c.row_a, c.row_b);
    if (env.model.locate(key).found) continue;
    const auto beats = kc::cmd_em_insert(key, 1, false, 0);
    const kc::Trace t = env.model.trial(beats);
    if (!t.chain || !t.rolled_back || t.displacements != bound || t.code != code) continue;
    expect(static_cast<int>(t.writes.size()) >= 2 * bound,
           format("the model's chain of %d displacements makes %zu row writes", bound, t.writes.size()));
    const int first = env.rng.range(0, moves.size() - 1);
    for (size_t k = 0; k < moves.size(); ++k) {
      const int move = moves[(first + k) % moves.size()];
      const kc::Trace prefix = env.model.trial(beats, move + 1);
      if (static_cast<int>(prefix.moved.size()) != move + 1) continue;
      bool alone = true;
      for (int j = move + 1; j < bound; ++j) alone = alone && t.writes[j] != t.writes[move];
      if (!alone) continue;
      for (int j = 0; j <= move; ++j) {
        const kc::Location at = env.model.locate(t.moved[j]);
        expect(at.found && !at.stash && t.writes[j] == at.bank * kc::kRows + at.row,
               format("row write %d of the model's chain is not the row of displaced entry %d", j, j + 1));
      }
      c.new_key = key;
      c.plan = t;
      c.move = move;
      return true;
    }
  }
  return false;
}

// the keys of the rows give few walks from one state of the lfsr, so a rolled-back insert moves it on when none of
// them fits; the insert's key stays in the stash
void plan_or_shift(Env& env, Case& c, std::shared_ptr<std::vector<kc::EmKey>> pool) {
  for (int shifts = 0; shifts <= 16; ++shifts) {
    if (plan_chain(env, c)) {
      if (shifts) std::printf("the lfsr was moved on by %d rolled-back inserts\n", shifts);
      return;
    }
    const kc::EmKey key = key_in_rows(env, c.options.wide, c.row_a, c.row_b);
    if (env.model.locate(key).found) continue;
    const uint8_t code = c.options.stash_full ? rc::kChainTooLong : rc::kOk;
    send_alone(env, kc::cmd_em_insert(key, env.rng.u32(), false, env.next_cookie()), code, "a rolled-back insert");
    expect(env.model.last_trace().rolled_back, "an insert meant to move the lfsr on was placed");
    if (code != rc::kOk) continue;
    c.keys.push_back(key);
    pool->push_back(key);
  }
  throw TestFail(format("no key of the rows gives a chain of %d whose move is rewritten only by the rollback",
                        c.options.bound));
}

// reads ERR_INJ_CTRL back to back until arm reads clear; returns the cycle of the answer
uint64_t poll_disarmed(Env& env, uint64_t timeout, const std::string& what) {
  const uint64_t limit = env.cycle() + timeout;
  for (;;) {
    auto op = env.wait_op(env.axi.read(reg::kErrInjCtrl), 200, "a read of ERR_INJ_CTRL");
    expect(op->resp == reg::kOkay, "a read of ERR_INJ_CTRL was refused");
    if (!(op->data & 1)) return op->finished;
    expect(env.cycle() < limit, "ERR_INJ_CTRL still armed " + what);
  }
}

// slot words of the displaced entries, watched through the backdoor in every cycle of step 3
struct Watch {
  struct Spot {
    int bank = 0, row = 0, slot = 0;
    EmBackdoor::Word before{}, written{};
    uint64_t changed = kNever;
  };
  std::vector<Spot> spots;
  void sample(const EmBackdoor& memory, uint64_t cycle) {
    for (size_t j = 0; j < spots.size(); ++j) {
      Spot& s = spots[j];
      if (s.changed != kNever) continue;
      const EmBackdoor::Word now = memory.slot_word(s.bank, s.row, s.slot);
      if (now == s.before) continue;
      s.changed = cycle;
      s.written = now;
    }
  }
};

int bits_apart(const EmBackdoor::Word& a, const EmBackdoor::Word& b) {
  int n = 0;
  for (int w = 0; w < EmBackdoor::kSlotWords; ++w) n += __builtin_popcount(a[w] ^ b[w]);
  return n;
}

// the backdoor reads a slot as empty exactly where the model holds nothing, in both rows of every bank
void check_backdoor(const EmBackdoor& memory, Env& env, const Case& c) {
  for (int bank = 0; bank < kc::kBanks; ++bank)
    for (int row : {c.row_a, c.row_b})
      for (int slot = 0; slot < kc::kSlots; ++slot) {
        const bool held = env.model.audit_em_slot(slot_index(bank, row, slot)).kind != 0;
        expect(held == !memory.slot_empty(bank, row, slot),
               format("the backdoor reads EM bank %d row %d slot %d as %s, the model %s", bank, row, slot,
                      held ? "empty" : "used", held ? "holds an entry there" : "has none"));
        expect(held == in_rows(c, bank, row), "the rows were not filled as planned");
      }
}

// every slot of the eight buckets
std::vector<EmBackdoor::Word> bucket_words(const EmBackdoor& memory, const Case& c) {
  std::vector<EmBackdoor::Word> words;
  for (int bank = 0; bank < kc::kBanks; ++bank)
    for (int slot = 0; slot < kc::kSlots; ++slot)
      words.push_back(memory.slot_word(bank, bank < 4 ? c.row_a : c.row_b, slot));
  return words;
}

// step 3: the insert alone with no lookups, with the word of the chosen move made uncorrectable
void run_chain(Env& env, Case& c) {
  auto memory = std::make_shared<EmBackdoor>(env.dut());
  check_backdoor(*memory, env, c);
  c.words_before = bucket_words(*memory, c);
  const auto& moved = c.plan.moved;
  auto watch = std::make_shared<Watch>();
  for (int j = 0; j <= c.move; ++j) {
    const kc::Location at = env.model.locate(moved[j]);
    const int slot = j == c.move ? c.target.slot : at.slot;
    watch->spots.push_back({at.bank, at.row, slot, memory->slot_word(at.bank, at.row, slot), {}, kNever});
  }
  // the entry that the move writes, in its own slot before the command
  const kc::Location mover = env.model.locate(moved[c.move - 1]);
  const int half = c.options.wide ? c.target.slot % 2 : 0;
  const EmBackdoor::Word mover_word = memory->slot_word(mover.bank, mover.row, mover.slot + half);

  env.drain_lookups();
  env.axi.set_timing(1.0, 0, 0);
  const uint16_t epoch = env.model.epoch();
  if (c.options.txn) send_alone(env, kc::cmd_begin(false, env.next_cookie()), rc::kOk, "BEGIN");
  env.on_cycle = [&env, memory, watch] { watch->sample(*memory, env.cycle()); };
  const uint64_t start = env.cycle();
  auto insert = env.insert(c.new_key, env.rng.u32(), env.rng.chance(0.2));

  // each row write of the chain up to the chosen move takes one arm
  std::vector<uint64_t> armed(c.move + 1, kNever), taken(c.move + 1, kNever);
  for (int j = 1; j <= c.move; ++j) {
    taken[j - 1] = poll_disarmed(env, 2000, format("before row write %d of the chain", j - 1));
    const int slot = j < c.move ? kInjectNothing : c.target.slot;
    auto op = env.wait_op(env.axi.write(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, slot, true)), 200,
                          "a write of ERR_INJ_CTRL");
    expect(op->resp == reg::kOkay, "a write of ERR_INJ_CTRL was refused");
    armed[j] = op->accepted();
  }
  taken[c.move] = poll_disarmed(env, 2000, format("after move %d of the chain", c.move));
  env.wait_commands();
  env.on_cycle = nullptr;
  env.default_timing();

  const auto& r = env.receipt_of(insert);
  const uint8_t want = c.options.stash_full ? rc::kChainTooLong : rc::kOk;
  expect(r.got.code == want, format("the insert answered %s, expected %s", code_name(r.got.code), code_name(want)));
  const bool commits = want == rc::kOk;
  const kc::Trace& done = env.model.last_trace();
  expect(done.displacements == c.options.bound && done.rolled_back && done.moved == c.plan.moved,
         "the model's chain is not the planned one");
  if (c.options.txn) {
    expect(r.got.epoch == epoch, "the insert inside the transaction moved the epoch");
    const auto commit = send_alone(env, kc::cmd_commit(env.next_cookie()), rc::kOk, "COMMIT");
    expect(env.receipt_of(commit).got.epoch == static_cast<uint16_t>(epoch + commits),
           format("COMMIT carries epoch %u after epoch %u", env.receipt_of(commit).got.epoch, epoch));
  } else {
    expect(r.got.epoch == static_cast<uint16_t>(epoch + commits),
           format("the insert carries epoch %u after epoch %u", r.got.epoch, epoch));
  }
  const kc::Location placed = env.model.locate(c.new_key);
  expect(commits ? placed.found && placed.stash : !placed.found, "the model did not put the new key where expected");

  std::printf("chain of %d displacements from cycle %llu, move %d into bank %d row %d slot %d:", c.options.bound,
              (unsigned long long)start, c.move, c.target.bank, c.target.row, c.target.slot);
  for (size_t j = 0; j < watch->spots.size(); ++j)
    std::printf(" write %zu in cycle %lld", j,
                watch->spots[j].changed == kNever ? -1ll : (long long)watch->spots[j].changed);
  std::printf("\n");
  for (int j = 1; j <= c.move; ++j)
    std::printf("  arm %d: disarmed read in cycle %llu, armed again in cycle %llu\n", j,
                (unsigned long long)taken[j - 1], (unsigned long long)armed[j]);

  // the stimulus must have reached the move: each write lands after its arm, and the move's word is the mover's
  // own codeword with the two bits flipped
  for (int j = 0; j <= c.move; ++j) {
    expect(watch->spots[j].changed != kNever, format("row write %d of the chain never changed its slot", j));
    expect(j == 0 || armed[j] < watch->spots[j].changed,
           format("the arm for row write %d was written in cycle %llu, after the write landed in cycle %llu", j,
                  (unsigned long long)armed[j], (unsigned long long)watch->spots[j].changed));
  }
  const Watch::Spot& bad = watch->spots[c.move];
  EmBackdoor::Word flipped = mover_word;
  for (int b : {c.bit_a, c.bit_b}) flipped[b / 32] ^= 1u << (b % 32);
  expect(bad.written == flipped,
         format("the word of move %d is not the mover's word with bits %d and %d flipped (%d bits apart)", c.move,
                c.bit_a, c.bit_b, bits_apart(bad.written, mover_word)));
}

// the codeword of a slot follows from its entry alone, as the move's word shows, so a bucket that holds what it
// held before the command holds the same words
void check_words(Env& env, const Case& c) {
  const std::vector<EmBackdoor::Word> after = bucket_words(EmBackdoor(env.dut()), c);
  for (size_t i = 0; i < after.size(); ++i) {
    const int bank = static_cast<int>(i) / kc::kSlots, slot = static_cast<int>(i) % kc::kSlots;
    expect(after[i] == c.words_before[i],
           format("bank %d row %d slot %d holds another word than before the command (%d bits apart)", bank,
                  bank < 4 ? c.row_a : c.row_b, slot, bits_apart(after[i], c.words_before[i])));
  }
}

// lookups of every key of the two rows, each checked against where the model holds it
void check_lookups(Env& env, const std::vector<kc::EmKey>& keys, std::shared_ptr<std::vector<kc::EmKey>> pool) {
  struct Seen {
    int results = 0;
    std::string wrong;
  };
  auto seen = std::make_shared<std::vector<Seen>>(keys.size());
  env.sb.on_result = [&env, keys, seen](const InFlight& f, const kc::Record& r) {
    if (r.init_miss || !r.em_valid) return;
    const kc::EmKey key = kc::em_key(env.sb.profile(f.lookup.profile), f.lookup.pv);
    const auto it = std::find(keys.begin(), keys.end(), key);
    if (it == keys.end()) return;
    Seen& s = (*seen)[it - keys.begin()];
    ++s.results;
    const kc::Location at = env.model.locate(key);
    const bool same = !at.found || (r.em_result == at.result && r.em_stash == at.stash);
    const bool good = !r.em_err && r.em_hit == at.found && same;
    if (!good && s.wrong.empty())
      s.wrong = format("em_hit %d em_err %d em_stash %d em_result 0x%06x, the model %s", r.em_hit, r.em_err,
                       r.em_stash, r.em_result,
                       at.found ? format("holds result 0x%06x%s", at.result, at.stash ? " in the stash" : "").c_str()
                                : "holds no entry");
  };
  *pool = keys;
  pool_lookups(env, pool, 0.9);
  env.wait_until(
      [&] {
        return std::all_of(seen->begin(), seen->end(), [](const Seen& s) { return s.results >= 3; });
      },
      40000, "three lookups of every key");
  env.drain_lookups();
  env.sb.on_result = nullptr;
  for (size_t i = 0; i < keys.size(); ++i)
    expect((*seen)[i].wrong.empty(),
           format("a lookup of key %s: %s", key_text(keys[i]).c_str(), (*seen)[i].wrong.c_str()));
}

// a check-only audit of one row in every bank, equal to the model and to the rows as they were filled
void check_audit(Env& env, int row, const maint::AuditResult& filled) {
  auto command = send_alone(env, maint::cmd_audit(maint::kTableEm, row, row, true, env.next_cookie()), rc::kOk,
                            format("the audit of row %d", row));
  const maint::AuditResult got = maint::audit_result(env.sb, command);
  const maint::AuditResult model = maint::audit_em(env.model, row, row, false);
  expect(got.live == 16 && got.uncorrectable == 0 && got.corrected == 0 && got.crc_sum == filled.crc_sum &&
             got.crc_sum == model.crc_sum,
         format("the audit of row %d returned %s, the model gives %s and the rows as filled %s", row,
                maint::describe(got).c_str(), maint::describe(model).c_str(), maint::describe(filled).c_str()));
}

// the only uncorrectable word ever written is the move's, so a logged event names its slot
void check_error_log(Env& env, const Case& c) {
  const uint32_t info = env.read(reg::kErrLogInfo);
  const uint32_t row = env.read(reg::kErrLogRow) & 0x1fff;
  const uint32_t irq = env.read(reg::kIrqStatus);
  std::printf("  ERR_LOG_INFO 0x%08x ERR_LOG_ROW %u IRQ_STATUS 0x%02x\n", info, row, irq);
  expect(!(irq & reg::kIrqCorrected), format("IRQ_STATUS 0x%02x shows a correctable error", irq));
  expect(!!(info & reg::kLogValid) == !!(irq & reg::kIrqUncorrectable),
         format("ERR_LOG_INFO 0x%08x and IRQ_STATUS 0x%02x disagree", info, irq));
  if (!(info & reg::kLogValid)) return;
  expect((info & reg::kLogUncorrectable) && reg::log_table(info) == 0 &&
             static_cast<int>(reg::log_bank(info)) == c.target.bank &&
             static_cast<int>(reg::log_slot(info)) == c.target.slot && static_cast<int>(row) == c.target.row,
         format("the error log names 0x%08x row %u, the only bad word was bank %d row %d slot %d", info, row,
                c.target.bank, c.target.row, c.target.slot));
}

// A cuckoo chain is rolled back while the word that one of its moves wrote reads uncorrectable. The keys of the
// test share one row of way A and one row of way B, and fill the eight buckets of those rows with the bound at 0.
// The injector is armed again for each row write of the chain up to the chosen move (slot 15 flips nothing but
// takes the arm), and the move's own arm flips two bits of the slot it writes. The rollback must restore every
// bucket, so lookups and check-only audits of both rows must equal the model, which knows nothing of the bad word.
//
// The bad word cannot be made through the memory backdoor instead: the bank checkers keep a shadow of every EM row
// and flag a word that changed without a write at its next read.
void em_rollback(Env& env, Options preset) {
  Case c;
  c.options = with_plusargs(preset);
  const Options& o = c.options;
  expect(o.bound >= 2 && o.bound <= kc::kCuckooBoundMax && o.move >= 0 && o.move < o.bound,
         format("bound %d and move %d: the move must lie inside the chain", o.bound, o.move));
  env.start();
  env.write_profile(kNarrow, em_profile(false, 0));
  env.write_profile(kWide, em_profile(true, 20));
  write_seeds(env, env.rng.u32(), env.rng.u32(), true);
  // the rows of a random crc, because the seeds leave some pairs of rows with no crc at all
  do {
    const uint32_t crc = env.rng.u32();
    c.row_a = static_cast<int>(kc::hash_mix(crc ^ env.model.seed_a()) & 0x3ff);
    c.row_b = static_cast<int>(kc::hash_mix(crc ^ env.model.seed_b()) & 0x3ff);
  } while (c.row_a == c.row_b);
  c.bit_a = env.rng.range(0, kc::kCodewordBits - 1);
  c.bit_b = env.rng.range(0, kc::kCodewordBits - 2);
  if (c.bit_b >= c.bit_a) ++c.bit_b;
  std::printf("%s keys, way A row %d, way B row %d, bound %d, bits %d and %d%s%s\n",
              o.wide ? "144-bit" : "72-bit", c.row_a, c.row_b, o.bound, c.bit_a, c.bit_b,
              o.txn ? ", in a transaction" : "", o.stash_full ? ", stash full" : "");

  // step 1
  auto pool = std::make_shared<std::vector<kc::EmKey>>();
  pool_lookups(env, pool, 0.9);
  fill(env, c, pool);
  std::printf("%zu keys inserted, %d of them in the stash\n", c.keys.size(), stash_used(env, c));

  // step 2
  set_cuckoo_bound(env, o.bound);
  plan_or_shift(env, c, pool);
  env.write(reg::kErrLogClear, 1);
  env.write(reg::kIrqStatus, reg::kIrqCorrected | reg::kIrqUncorrectable);
  env.write(reg::kErrInjBits, reg::inj_bits(c.bit_a, c.bit_b));
  env.write(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, kInjectNothing, true));
  env.expect_reg(reg::kErrInjCtrl, reg::inj_ctrl(true, 0, kInjectNothing, true), reg::kInjCtrlFields);
  env.model.arm_injection(0, kInjectNothing, true, c.bit_a, c.bit_b);
  c.target = env.model.locate(c.plan.moved[c.move]);
  if (o.wide) c.target.slot += env.rng.range(0, 1);
  c.audit_a = maint::audit_em(env.model, c.row_a, c.row_a, false);
  c.audit_b = maint::audit_em(env.model, c.row_b, c.row_b, false);
  env.run(env.rng.range(50, 200));

  // step 3
  run_chain(env, c);
  expect(!env.model.injection_armed(), "the model did not take the arm of the chain's first row write");
  env.expect_reg(reg::kErrInjCtrl, 0, 1);
  check_error_log(env, c);

  // every key of the two rows, and both rows audited
  std::vector<kc::EmKey> keys = c.keys;
  keys.push_back(c.new_key);
  auto audit = std::make_shared<maint::AuditModel>(env.model);
  env.sb.extra_command = [audit](const std::vector<uint64_t>& beats, kc::Receipt& want, std::vector<TailBeat>& tail) {
    return audit->answer(beats, want, tail);
  };
  check_lookups(env, keys, pool);
  pool_lookups(env, pool, 0.9);
  check_audit(env, c.row_a, c.audit_a);
  check_audit(env, c.row_b, c.audit_b);
  env.drain_lookups();
  env.sb.extra_command = nullptr;
  env.expect_reg(reg::kEmCount, static_cast<uint32_t>(env.model.em_count()), 0x1ffff);
  check_words(env, c);
}

Options preset_wide() {
  Options o;
  o.wide = true;
  return o;
}

Options preset_txn() {
  Options o;
  o.txn = true;
  return o;
}

Options preset_deep() {
  Options o;
  o.bound = 8;
  o.move = 0;
  return o;
}

Options preset_stash_full() {
  Options o;
  o.stash_full = true;
  return o;
}

void em_rollback_bad_word(Env& env) { em_rollback(env, Options{}); }
void em_rollback_bad_word_wide(Env& env) { em_rollback(env, preset_wide()); }
void em_rollback_bad_word_txn(Env& env) { em_rollback(env, preset_txn()); }
void em_rollback_bad_word_deep(Env& env) { em_rollback(env, preset_deep()); }
void em_rollback_bad_word_stash_full(Env& env) { em_rollback(env, preset_stash_full()); }

const TestRegistrar registrar{
    {"em_rollback_bad_word", em_rollback_bad_word, 300000},
    {"em_rollback_bad_word_wide", em_rollback_bad_word_wide, 300000},
    {"em_rollback_bad_word_txn", em_rollback_bad_word_txn, 300000},
    {"em_rollback_bad_word_deep", em_rollback_bad_word_deep, 300000},
    {"em_rollback_bad_word_stash_full", em_rollback_bad_word_stash_full, 300000},
};

}  // namespace
}  // namespace tb
