#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tb_common.h"
#include "tb_maint_model.h"
#include "tb_tests.h"

namespace tb {
namespace {

// One IPv4 /24 in each of the 64 vrfs 1024 to 1087 fills the four L2 rows of the IPv4 L1 entry of key length 0
// (doc/interface.rst, Route placement): the first route creates the entry, each vrf adds its length-12 pivot in the
// lowest free slot of the entry's row in the lowest bank that has one, and a full row makes the entry take a new row
// in the bank with the most free rows among those it does not use, so vrf 1024 + 16 b + s holds bank b, slot s.
//
// The pivot of vrf 1088 then finds no slot and the entry cannot grow, so the entry is split (Entry split). The walk
// over the 64 pivot keys from length 0 reaches 0100000/7 with 32 pivots under each child and takes that node, so vrfs
// 1024 to 1055 move to a new entry of length 7 and vrfs 1056 to 1087 stay. The old entry's pack comes first: its 32
// pivots, in order of old bank and slot, fill a row in bank 0 (every bank has 319 free rows, the lower bank wins the
// tie) and then one in bank 1. The split's first L2 row write is therefore the bank-0 row holding vrfs 1056 to 1071
// in slots 0 to 15, and an armed L2 injection of slot s breaks the pivot of vrf 1056 + s. The insert starts again
// under the old entry, reads that row and must fail with UNCORRECTABLE, changing nothing.
constexpr uint16_t kFirstVrf = 1024;
constexpr int kVrfs = 64;
constexpr uint16_t kLastVrf = kFirstVrf + kVrfs - 1;
constexpr uint16_t kNewVrf = kLastVrf + 1;
// vrfs 1024 to 1055 move to the new entry, 1056 to 1087 stay in the old one
constexpr uint16_t kMovedLast = kFirstVrf + kVrfs / 2 - 1;
constexpr uint16_t kOldFirst = kMovedLast + 1;
// the pivot of vrf kOldFirst + s sits in slot s of the split's first L2 row write
constexpr int kL2Table = maint::kTableL2;
constexpr int kL2Last = maint::kTableRows[maint::kTableL2] - 1;
// every bucket of this test lies in rows 0 to 32 (65 buckets at the lowest free rows, half 0 before half 1); the L3
// audits read rows 0 to 127, so a stray word next to them is counted too
constexpr int kL3Last = 127;
// one fixed slot and bit pair, then random ones
constexpr int kFixedSlot = 12;
constexpr int kFixedBitA = 109;
constexpr int kFixedBitB = 113;
// two distinct bits of the 132-bit L2 codeword make the word uncorrectable
constexpr int kBitLast = 131;
// cycles from sending a command to its receipt before the test calls it hung
constexpr uint64_t kReceiptBound = 20000;
// lookup cycles after the route changes of steps 5 and 6
constexpr uint64_t kLookupCycles = 3000;
constexpr uint64_t kMinVrfHits = 20;

uint16_t nexthop_24(uint16_t vrf) { return static_cast<uint16_t>(0x100 + (vrf - kFirstVrf)); }
uint16_t nexthop_28(uint16_t vrf) { return static_cast<uint16_t>(0x200 + (vrf - kFirstVrf)); }

struct Plan {
  int number = 0;
  bool txn = false;
  int slot = 0, bit_a = 0, bit_b = 0;
};

// lpm hits of IPv4 lookups by vrf since the last clear
struct Watch {
  std::map<uint16_t, uint64_t> hits;
  uint64_t lpm_err = 0;
  uint64_t hits_in(uint16_t first, uint16_t last) const {
    uint64_t n = 0;
    for (const auto& [vrf, count] : hits)
      if (vrf >= first && vrf <= last) n += count;
    return n;
  }
  uint64_t of(uint16_t vrf) const {
    const auto found = hits.find(vrf);
    return found == hits.end() ? 0 : found->second;
  }
};

// the insert that the test answers itself, by cookie
struct Refusal {
  bool armed = false;
  uint16_t cookie = 0;
};

class EsplitRound {
 public:
  EsplitRound(Env& env, ResultCounts& counts, std::shared_ptr<Refusal> refusal, const Plan& plan)
      : env_(env), counts_(counts), refusal_(std::move(refusal)), plan_(plan), watch_(std::make_shared<Watch>()) {}

  void run() {
    try {
      body();
    } catch (const TestFail& e) {
      issues_.push_back(format("stopped during %s: %s", stage_.c_str(), e.what()));
    }
    if (issues_.empty()) return;
    std::string text = format("round %d (%s, L2 slot %d, bits %d and %d): ", plan_.number, mode(), plan_.slot,
                              plan_.bit_a, plan_.bit_b);
    for (size_t i = 0; i < issues_.size(); ++i) text += (i ? "; " : "") + issues_[i];
    throw TestFail(text);
  }

 private:
  const char* mode() const { return plan_.txn ? "inside a transaction" : "commands alone"; }

  void body() {
    stage_ = "the set-up";
    env_.start();
    const double load = plan_.number <= 2 ? 0.7 : 0.6 + 0.2 * (env_.rng.range(0, 100) / 100.0);
    t_ = table_setup(env_, counts_, load);
    // the test's own bounds report a hang before the harness watchdog does
    env_.set_watchdog(4 * kReceiptBound);
    if (env_.rng.chance(0.5))
      env_.cmd.set_timing(0.0, 1, 0.0, 1);
    else
      env_.cmd.set_timing(0.3, 5, 0.2, 3);
    env_.sink.set_ready(env_.rng.chance(0.5) ? 1.0 : 0.6);
    auto watch = watch_;
    auto counted = env_.sb.on_result;
    env_.sb.on_result = [&env = env_, watch, counted](const InFlight& f, const kc::Record& r) {
      counted(f, r);
      if (r.init_miss || !r.lpm_valid) return;
      const kc::LpmKey key = kc::lpm_key(env.sb.profile(f.lookup.profile), f.lookup.pv);
      if (key.ipv6) return;
      if (r.lpm_hit) ++watch->hits[key.vrf];
      if (r.lpm_err) ++watch->lpm_err;
    };

    // step 1: one /24 in each of the 64 vrfs, every command alone
    for (uint16_t vrf = kFirstVrf; vrf <= kLastVrf; ++vrf) {
      stage_ = format("step 1, the insert of vrf %u", vrf);
      insert_ok(make_route(false, vrf, 24, env_.rng.u32(), nexthop_24(vrf)));
      env_.run(env_.rng.range(0, 120));
    }
    env_.run(500 + env_.rng.range(0, 500));
    stage_ = "step 1, the audits";
    // set-up checks: a mismatch here is a fault of the set-up, so it stops the round
    const maint::AuditResult l2_setup = audit(kL2Table, kL2Last);
    const maint::AuditResult l2_want = expected_l2();
    expect(l2_setup.beat() == l2_want.beat(),
           format("set-up: the L2 audit after the 64 inserts returned %s, the placement rules give %s",
                  maint::describe(l2_setup).c_str(), maint::describe(l2_want).c_str()));
    check_l3("after the 64 inserts", true);

    new_route_ = make_route(false, kNewVrf, 24, env_.rng.u32(), nexthop_24(kNewVrf));
    // steps 2 and 3: the insert of vrf 1088, whose entry split takes the armed flip in its first L2 row write
    step3();
    if (!plan_.txn) {
      // step 4: the failed insert changed nothing, and the rows it wrote are free and written empty
      stage_ = "step 4, the audits after the failed insert";
      check_l2("after the failed insert");
      check_l3("after the failed insert");
    }

    // step 5: a /28 into a vrf of each half, in random order
    const uint16_t old_vrf = static_cast<uint16_t>(env_.rng.range(kOldFirst, kLastVrf));
    const uint16_t moved_vrf = static_cast<uint16_t>(env_.rng.range(kFirstVrf, kMovedLast));
    const bool old_first = env_.rng.chance(0.5);
    for (int i = 0; i < 2; ++i) {
      const uint16_t vrf = (i == 0) == old_first ? old_vrf : moved_vrf;
      const char* half = vrf >= kOldFirst ? "old" : "moved";
      stage_ = format("step 5, the /28 insert into vrf %u (%s half)", vrf, half);
      insert_ok(nested_28(vrf));
      stage_ = format("step 5, lookups after the /28 insert into vrf %u (%s half)", vrf, half);
      gap();
    }
    if (plan_.txn) {
      stage_ = "step 5, the COMMIT";
      commit();
    }
    stage_ = "step 5, lookups of every route";
    look({bad_vrf(), old_vrf, moved_vrf}, "after the /28 inserts");
    stage_ = "step 5, the audits";
    check_l2("after the /28 inserts");
    check_l3("after the /28 inserts");

    // step 6: the insert of step 3 again with nothing armed; the entry splits and vrf 1088 takes a pivot
    if (plan_.txn) {
      stage_ = "step 6, the BEGIN";
      begin();
    }
    stage_ = format("step 6, the insert of vrf %u with nothing armed", kNewVrf);
    insert_ok(new_route_);
    if (plan_.txn) {
      stage_ = "step 6, the COMMIT";
      commit();
    }
    stage_ = "step 6, the audits";
    check_l2("after the split");
    check_l3("after the split");

    // both split entries take routes: a /28 into another vrf of each half, alone
    const uint16_t old_again = other_vrf(kOldFirst, kLastVrf, old_vrf);
    const uint16_t moved_again = other_vrf(kFirstVrf, kMovedLast, moved_vrf);
    for (uint16_t vrf : {old_again, moved_again}) {
      stage_ = format("step 6, the /28 insert into vrf %u after the split", vrf);
      insert_ok(nested_28(vrf));
      stage_ = format("step 6, lookups after the /28 insert into vrf %u", vrf);
      gap();
    }
    stage_ = "step 6, lookups of every route";
    look({bad_vrf(), kNewVrf, old_again, moved_again}, "after the split");
    stage_ = "step 6, the audits after the last inserts";
    check_l2("after the last inserts");
    check_l3("after the last inserts");

    std::printf("lpm_esplit_fail round %d (%s): slot %d bits %d and %d, %zu routes, vrf %u of the broken slot hit "
                "%llu times in the last lookups\n",
                plan_.number, mode(), plan_.slot, plan_.bit_a, plan_.bit_b, routes_.size(), bad_vrf(),
                (unsigned long long)watch_->of(bad_vrf()));
  }

  // the BEGIN of a transaction round, the armed insert and what the specification says of it
  void step3() {
    if (plan_.txn) {
      stage_ = "step 3, the BEGIN";
      begin();
    }
    stage_ = "step 2, arming the L2 injection";
    env_.run(env_.rng.range(0, 300));
    env_.write(reg::kErrLogClear, 1);
    env_.write(reg::kIrqStatus, reg::kIrqCorrected | reg::kIrqUncorrectable);
    env_.write(reg::kErrInjBits, reg::inj_bits(plan_.bit_a, plan_.bit_b));
    env_.write(reg::kErrInjCtrl, reg::inj_ctrl(true, kL2Table, plan_.slot, true));
    env_.expect_reg(reg::kErrInjCtrl, reg::inj_ctrl(true, kL2Table, plan_.slot, true), reg::kInjCtrlFields);
    env_.expect_reg(reg::kErrInjBits, reg::inj_bits(plan_.bit_a, plan_.bit_b),
                    KC_ERR_INJ_BIT_A_MASK | KC_ERR_INJ_BIT_B_MASK);

    stage_ = format("step 3, the insert of vrf %u with the L2 injection armed", kNewVrf);
    const uint16_t epoch = env_.model.epoch();
    const uint16_t cookie = env_.next_cookie();
    // the test answers this insert: UNCORRECTABLE with the committed epoch, and the model is left as it is
    refusal_->armed = true;
    refusal_->cookie = cookie;
    const ReceiptLog got = command(kc::cmd_lpm_insert(new_route_, cookie), "the armed insert");
    refusal_->armed = false;
    expect(got.got.code == rc::kUncorrectable && got.got.epoch == epoch,
           format("the insert answered %s with epoch 0x%x, expected UNCORRECTABLE with epoch 0x%x",
                  code_name(got.got.code), got.got.epoch, epoch));

    // the split's first L2 row write took the injection, and the insert's read of that word is in the error log
    const uint32_t ctrl = env_.read(reg::kErrInjCtrl);
    if (ctrl & 1) issues_.push_back(format("set-up: ERR_INJ_CTRL reads 0x%08x, still armed after the insert", ctrl));
    const uint32_t info = env_.read(reg::kErrLogInfo);
    const uint32_t row = env_.read(reg::kErrLogRow) & 0x1fff;
    const bool logged = (info & reg::kLogValid) && (info & reg::kLogUncorrectable) && reg::log_table(info) == 1 &&
                        reg::log_bank(info) == 0 && static_cast<int>(reg::log_slot(info)) == plan_.slot;
    if (!logged)
      issues_.push_back(format("set-up: the error log after the insert holds 0x%08x row %u, expected an uncorrectable "
                               "L2 word in bank 0 slot %d (the pivot of vrf %u in the old entry's first new row)",
                               info, row, plan_.slot, bad_vrf()));
    std::printf("lpm_esplit_fail round %d: insert of vrf %u answered %s in cycle %llu; error log 0x%08x row %u\n",
                plan_.number, kNewVrf, code_name(got.got.code), (unsigned long long)got.taken, info, row);
  }

  uint16_t bad_vrf() const { return static_cast<uint16_t>(kOldFirst + plan_.slot); }

  uint16_t other_vrf(uint16_t first, uint16_t last, uint16_t not_this) {
    for (;;) {
      const uint16_t vrf = static_cast<uint16_t>(env_.rng.range(first, last));
      if (vrf != not_this) return vrf;
    }
  }

  // a /28 inside the vrf's /24, so that it answers a sixteenth of the /24's addresses
  kc::Route nested_28(uint16_t vrf) const {
    for (const auto& r : routes_)
      if (r.vrf == vrf && r.length == 24)
        return make_route(false, vrf, 28, r.address | (static_cast<uint64_t>(vrf & 0xf) << 4), nexthop_28(vrf));
    throw TestFail(format("no /24 in vrf %u", vrf));
  }

  // the transaction changed a table, so its COMMIT moves the epoch by one
  void commit() {
    const uint16_t before = env_.model.epoch();
    const ReceiptLog c = command(kc::cmd_commit(env_.next_cookie()), "the COMMIT");
    expect(c.got.code == rc::kOk && c.got.epoch == static_cast<uint16_t>(before + 1),
           format("the COMMIT answered %s with epoch 0x%x, expected OK with epoch 0x%x", code_name(c.got.code),
                  c.got.epoch, (before + 1) & 0xffff));
  }

  void begin() {
    const ReceiptLog b = command(kc::cmd_begin(false, env_.next_cookie()), "the BEGIN");
    expect(b.got.code == rc::kOk, format("the BEGIN answered %s", code_name(b.got.code)));
  }

  // one command alone: sent with nothing in flight, and its receipt taken within the bound
  ReceiptLog command(std::vector<uint64_t> beats, const std::string& what) {
    expect(!env_.cmd.busy() && env_.sb.receipts_outstanding() == 0, what + " would not be sent alone");
    const uint64_t sent = env_.cycle();
    const CommandPtr c = env_.send(std::move(beats));
    if (!await_receipt(env_, c, sent + kReceiptBound))
      throw TestFail(format("%s sent in cycle %llu got no receipt by cycle %llu (hung)", what.c_str(),
                            (unsigned long long)sent, (unsigned long long)env_.cycle()));
    return *receipt_log(env_, c);
  }

  void insert_ok(const kc::Route& r) {
    const ReceiptLog got = command(kc::cmd_lpm_insert(r, env_.next_cookie()), "the insert");
    expect(got.got.code == rc::kOk,
           format("the insert of a /%d in vrf %u answered %s, expected OK", r.length, r.vrf, code_name(got.got.code)));
    if (std::none_of(routes_.begin(), routes_.end(), [&](const kc::Route& o) { return o.vrf == r.vrf; }))
      bucket_order_.push_back(r.vrf);
    routes_.push_back(r);
    aim();
  }

  // lookups at every route, weighted towards the vrf of the broken slot and the /28 routes, and at vrfs without any
  void aim() {
    t_->routes = routes_;
    for (const auto& r : routes_) {
      const int weight = r.vrf == bad_vrf() ? 8 : r.length == 28 || r.vrf == kNewVrf ? 4 : 0;
      for (int i = 0; i < weight; ++i) t_->routes.push_back(r);
    }
    t_->vrfs.clear();
    for (int vrf = kFirstVrf - 1; vrf <= kNewVrf + 1; ++vrf) t_->vrfs.push_back(static_cast<uint16_t>(vrf));
  }

  void gap() { env_.run(env_.rng.range(0, 400)); }

  // lookups for a while; each result is checked by the scoreboard against the model (lpm_err 0 included), and the
  // named vrfs must have been hit often enough that a wrong answer there would have been seen
  void look(const std::vector<uint16_t>& vrfs, const std::string& when) {
    watch_->hits.clear();
    watch_->lpm_err = 0;
    env_.run(kLookupCycles);
    for (uint16_t vrf : vrfs)
      if (watch_->of(vrf) < kMinVrfHits)
        issues_.push_back(format("only %llu lookups hit a route of vrf %u %s", (unsigned long long)watch_->of(vrf),
                                 vrf, when.c_str()));
    const uint64_t old_hits = watch_->hits_in(kOldFirst, kLastVrf), moved_hits = watch_->hits_in(kFirstVrf, kMovedLast);
    if (old_hits < 4 * kMinVrfHits || moved_hits < 4 * kMinVrfHits)
      issues_.push_back(format("only %llu and %llu lookups hit the old and the moved half %s",
                               (unsigned long long)old_hits, (unsigned long long)moved_hits, when.c_str()));
    std::printf("lpm_esplit_fail round %d %s: %llu hits in vrfs %u-%u, %llu in vrfs %u-%u, %llu in vrf %u, lpm_err "
                "%llu\n",
                plan_.number, when.c_str(), (unsigned long long)old_hits, kOldFirst, kLastVrf,
                (unsigned long long)moved_hits, kFirstVrf, kMovedLast, (unsigned long long)watch_->of(bad_vrf()),
                bad_vrf(), (unsigned long long)watch_->lpm_err);
  }

  maint::AuditResult audit(int table, int last) {
    const ReceiptLog got = command(maint::cmd_audit(table, 0, last, true, env_.next_cookie()),
                                   format("the check-only AUDIT of %s", maint::kTableNames[table]));
    expect(got.got.code == rc::kOk, format("the AUDIT of %s answered %s", maint::kTableNames[table],
                                           code_name(got.got.code)));
    return maint::audit_result(env_.sb, got.command);
  }

  // The L2 audit the placement rules give; the model holds routes, not pivots. Every entry of this test is shorter
  // than 12 bits and every vrf holds at most two routes, so each vrf with a route has exactly one pivot, its
  // length-12 vrf pivot with one bucket and no default (a length-12 pivot has none), and nothing else is live. The
  // first route of a vrf takes a new bucket at the lowest free IPv4 row, half 0 before half 1, and no bucket is
  // ever freed here, so the k-th vrf to receive a route holds bucket number 2 * row + half = k.
  maint::AuditResult expected_l2() const {
    maint::AuditResult want;
    for (size_t k = 0; k < bucket_order_.size(); ++k) {
      ++want.live;
      want.crc_sum += maint::l2_digest(12, bucket_order_[k], 0, false, true, static_cast<int>(k), false, 0);
    }
    // the model's routes name the same pivots
    const maint::AuditResult model = maint::audit_lpm(env_.model, kL2Table, 0, kL2Last);
    expect(model.live == want.live, format("the model holds routes in %llu vrfs, the test placed %llu",
                                           (unsigned long long)model.live, (unsigned long long)want.live));
    return want;
  }

  void check_l2(const std::string& when) {
    const maint::AuditResult want = expected_l2();
    const maint::AuditResult got = audit(kL2Table, kL2Last);
    std::printf("lpm_esplit_fail round %d %s: L2 audit %s\n", plan_.number, when.c_str(), maint::describe(got).c_str());
    if (got.beat() != want.beat())
      issues_.push_back(format("the check-only L2 audit of rows 0 to %d %s returned %s, the %zu pivots of the routes "
                               "give %s",
                               kL2Last, when.c_str(), maint::describe(got).c_str(), bucket_order_.size(),
                               maint::describe(want).c_str()));
  }

  // the model's routes, all of them in rows 0 to 32
  void check_l3(const std::string& when, bool set_up = false) {
    const maint::AuditResult want = maint::audit_lpm(env_.model, maint::kTableL3, 0, 0);
    const maint::AuditResult got = audit(maint::kTableL3, kL3Last);
    if (got.beat() == want.beat()) return;
    const std::string text = format("%sthe check-only L3 audit of rows 0 to %d %s returned %s, the model's routes give "
                                    "%s",
                                    set_up ? "set-up: " : "", kL3Last, when.c_str(), maint::describe(got).c_str(),
                                    maint::describe(want).c_str());
    if (set_up) throw TestFail(text);
    issues_.push_back(text);
  }

  Env& env_;
  ResultCounts& counts_;
  std::shared_ptr<Refusal> refusal_;
  Plan plan_;
  std::shared_ptr<Watch> watch_;
  std::shared_ptr<TableTraffic> t_;
  std::vector<kc::Route> routes_;
  // vrfs in the order their first route was placed, which is the order of their buckets
  std::vector<uint16_t> bucket_order_;
  kc::Route new_route_;
  std::string stage_;
  std::vector<std::string> issues_;
};

// An LPM_INSERT whose entry split takes an uncorrectable L2 word in its first row write must fail with UNCORRECTABLE
// and change nothing (doc/interface.rst, LPM commands and Entry split): audits count only reachable pivots and later
// inserts into either half, and the same insert without the error, succeed. Four rounds from reset: the reported
// slot and bit pair alone and inside a transaction, then a random slot and pair each way, under lookups in about
// 70 % of cycles.
void lpm_esplit_fail(Env& env) {
  ResultCounts counts;
  auto refusal = std::make_shared<Refusal>();
  // audits are answered by the test (the header as for any command, the result beat checked by the round), and so is
  // the armed insert; every other command is the model's
  env.sb.extra_command = [&env, refusal](const std::vector<uint64_t>& beats, kc::Receipt& want,
                                         std::vector<TailBeat>& tail) {
    if (beats.empty()) return false;
    const uint8_t opcode = static_cast<uint8_t>(beats[0] >> 56);
    if (opcode == maint::kOpAudit) {
      want = maint::audit_header(env.model, beats);
      tail = {{0, 0}};
      return true;
    }
    if (opcode != op::kLpmInsert || !refusal->armed || cookie_of(beats) != refusal->cookie) return false;
    want = kc::Receipt{};
    want.opcode = opcode;
    want.code = rc::kUncorrectable;
    want.cookie = refusal->cookie;
    want.epoch = env.model.epoch();
    return true;
  };

  std::vector<Plan> plans = {{1, false, kFixedSlot, kFixedBitA, kFixedBitB},
                             {2, true, kFixedSlot, kFixedBitA, kFixedBitB}};
  for (int n = 3; n <= 4; ++n) {
    Plan p;
    p.number = n;
    p.txn = n == 4;
    p.slot = env.rng.range(0, 15);
    p.bit_a = env.rng.range(0, kBitLast);
    do p.bit_b = env.rng.range(0, kBitLast);
    while (p.bit_b == p.bit_a);
    plans.push_back(p);
  }
  for (const Plan& plan : plans) EsplitRound(env, counts, refusal, plan).run();

  std::printf("lpm_esplit_fail: %zu rounds, %llu lookups hit routes\n", plans.size(),
              (unsigned long long)counts.lpm_hit);
  expect(counts.lpm_hit > 20000, format("only %llu lookups hit routes", (unsigned long long)counts.lpm_hit));
  env.sb.extra_command = nullptr;
  finish(env);
}

const TestRegistrar registrar{
    {"lpm_esplit_fail", lpm_esplit_fail, 2000000},
};

}  // namespace
}  // namespace tb
