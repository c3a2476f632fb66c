#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "tb_backdoor.h"
#include "tb_common.h"
#include "tb_maint_model.h"
#include "tb_tests.h"

namespace tb {
namespace {

// eight IPv6 buckets in rows 3000 to 3007; SET_SPLIT 3008 evacuates all of them into rows 3008 and up
constexpr int kOldSplit = 3000;
constexpr int kNewSplit = 3008;
constexpr int kVrfs = 8;
constexpr uint16_t kFirstVrf = 100;
constexpr uint16_t kLastVrf = kFirstVrf + kVrfs - 1;
// the rows the audits read: every bucket the move can take beyond the new split, and one more
constexpr int kCopyFirst = kNewSplit;
constexpr int kCopyLast = 3016;
constexpr int kRounds = 4;
// cycles from sending a command to its receipt before the test calls it hung
constexpr uint64_t kReceiptBound = 20000;

// rows of first..last with a word in either half
std::vector<int> used_rows(const L3Backdoor& memory, int first, int last) {
  std::vector<int> rows;
  for (int row = first; row <= last; ++row)
    if (!memory.row_empty(0, row) || !memory.row_empty(1, row)) rows.push_back(row);
  return rows;
}

std::string row_list(const std::vector<int>& rows) {
  if (rows.empty()) return "none";
  std::string text;
  for (int row : rows) text += (text.empty() ? "" : " ") + std::to_string(row);
  return text;
}

// the L3 digest of the model's routes whose bucket lies in rows first..last; every route here is an IPv6 route
// alone in the bucket of its vrf, at the row the set-up located
maint::AuditResult expected_l3(const Env& env, const std::map<uint16_t, int>& bucket_row, int first, int last) {
  maint::AuditResult want;
  for (const kc::Route& route : env.model.audit_routes()) {
    if (route.length == 0) continue;
    const auto found = bucket_row.find(route.vrf);
    expect(route.ipv6 && found != bucket_row.end(), "the model holds a route the test did not place");
    if (found->second < first || found->second > last) continue;
    want.live += 2;
    want.crc_sum += maint::l3_digest(route.length, static_cast<uint32_t>(route.address >> 32), route.nexthop);
    want.crc_sum += maint::l3_digest(route.length, static_cast<uint32_t>(route.address), route.nexthop);
  }
  return want;
}

// one attempt of the move: what the test armed and what the per-cycle hook and the receipt observer saw
struct EvacRound {
  int number = 0;
  bool armed = false, fired = false, shown = false;
  uint16_t split_cookie = 0;
  int half = 0, row = 0, slot = 0, bit_a = 0, bit_b = 0;
  uint64_t fired_cycle = kNever, shown_cycle = kNever, cleared_cycle = kNever;
  // copy rows holding words when the route word was broken, and when the SET_SPLIT receipt showed
  std::vector<int> copies_at_flip, copies_at_receipt;
};

// SET_SPLIT 3008 over eight live IPv6 buckets, whose move pass reads the last bucket as uncorrectable after it has
// copied the others; two check-only audits of the copy rows queued right behind it must find them empty, and later
// commands must complete
void lpm_evac_audit(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts, 0.5);
  // the test's own bounds report a hang before the harness watchdog does
  env.set_watchdog(4 * kReceiptBound);
  L3Backdoor memory(env.dut());

  // audits are answered by the test: the header as for any command, the result beat checked below
  env.sb.extra_command = [&env](const std::vector<uint64_t>& beats, kc::Receipt& want, std::vector<TailBeat>& tail) {
    if (beats.empty() || uint8_t(beats[0] >> 56) != maint::kOpAudit) return false;
    want = maint::audit_header(env.model, beats);
    tail = {{0, 0}};
    return true;
  };
  auto audit = [&env](int first, int last) {
    return env.send(maint::cmd_audit(maint::kTableL3, first, last, true, env.next_cookie()));
  };

  // no route yet, so the split moves at once
  auto lower = env.send(kc::cmd_set_split(kOldSplit, env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(lower).got.code == rc::kOk, "SET_SPLIT 3000 over empty tables was refused");
  env.expect_reg(KC_REG_LPM_SPLIT, kOldSplit, 0x1fff);
  expect(used_rows(memory, kOldSplit, kc::kL3Rows - 1).empty(), "set-up: IPv6 rows hold words before any route");

  // one IPv6 /48 in each of eight new vrfs, one command each: each takes slot 0 of a new bucket at the lowest free
  // IPv6 row, and its vrf pivot the next slot of the entry's row, so the move visits the buckets in this order
  std::vector<kc::Route> routes;
  std::map<uint16_t, int> bucket_row;
  for (int i = 0; i < kVrfs; ++i) {
    const kc::Route r = make_route(true, static_cast<uint16_t>(kFirstVrf + i), 48, env.rng.u64(),
                                   static_cast<uint16_t>(env.rng.range(1, 0xffff)));
    const std::vector<int> before = used_rows(memory, kOldSplit, kc::kL3Rows - 1);
    auto insert = lpm_insert(env, r);
    env.wait_commands();
    expect(env.receipt_of(insert).got.code == rc::kOk, format("set-up: the insert in VRF %u was refused", r.vrf));
    std::vector<int> taken;
    for (int row : used_rows(memory, kOldSplit, kc::kL3Rows - 1))
      if (std::find(before.begin(), before.end(), row) == before.end()) taken.push_back(row);
    expect(taken.size() == 1 && taken[0] == kOldSplit + i && !memory.row_empty(0, taken[0]) &&
               !memory.row_empty(1, taken[0]),
           format("set-up: the route of VRF %u took rows %s, expected both halves of row %d", r.vrf,
                  row_list(taken).c_str(), kOldSplit + i));
    bucket_row[r.vrf] = taken[0];
    routes.push_back(r);
  }

  // lookups in about half the cycles, at the routes and at two vrfs without any
  auto aim = [&](bool with_last) {
    t->routes.clear();
    t->vrfs = {static_cast<uint16_t>(kFirstVrf - 1), static_cast<uint16_t>(kLastVrf + 1)};
    for (const auto& r : routes) {
      if (!with_last && r.vrf == kLastVrf) continue;
      t->routes.push_back(r);
      t->vrfs.push_back(r.vrf);
    }
  };
  aim(true);
  env.run(1500);

  auto round = std::make_shared<EvacRound>();
  // the first copy write of the move pass breaks the last bucket's route word; the hook then watches the copy rows
  // until they are written empty again
  env.on_cycle = [&env, round, memory]() mutable {
    if (!round->armed) return;
    if (!round->fired) {
      const std::vector<int> copies = used_rows(memory, kCopyFirst, kCopyLast);
      if (copies.empty()) return;
      memory.l3_flip(round->half, round->row, round->slot, round->bit_a, round->bit_b);
      round->fired = true;
      round->fired_cycle = env.cycle();
      round->copies_at_flip = copies;
      kc::Model::TableFault fault;
      fault.table = maint::kTableL3;
      fault.broken = true;
      fault.ipv6 = true;
      fault.vrf = kLastVrf;
      fault.lost = 1;
      fault.lost_vrf = kLastVrf;
      fault.lost_low = 1;
      fault.lost_high = 64;
      env.model.add_table_fault(fault);
      return;
    }
    if (round->cleared_cycle == kNever && used_rows(memory, kCopyFirst, kCopyLast).empty())
      round->cleared_cycle = env.cycle();
  };
  // the SET_SPLIT is complete when its receipt shows, so its copies must be gone by then
  auto shown_before = env.sink.on_visible;
  env.sink.on_visible = [round, memory, shown_before](uint64_t beat, uint64_t cycle) {
    const kc::Receipt r = kc::Receipt::unpack(beat);
    if (round->armed && !round->shown && r.opcode == op::kSetSplit && r.cookie == round->split_cookie) {
      round->shown = true;
      round->shown_cycle = cycle;
      round->copies_at_receipt = used_rows(memory, kCopyFirst, kCopyLast);
      if (!round->fired && r.code != rc::kOk)
        throw TestFail(format("round %d: SET_SPLIT %d answered %s in cycle %llu before the move pass wrote any "
                              "copy row; the set-up did not hit the move pass",
                              round->number, kNewSplit, code_name(r.code), (unsigned long long)cycle));
    }
    shown_before(beat, cycle);
  };

  for (int n = 1; n <= kRounds; ++n) {
    // lookups keep away from the bucket that will be broken; the random gap shifts the commands against the traffic
    aim(false);
    env.run(40 + env.rng.range(0, 600));
    if (env.rng.chance(0.5))
      env.cmd.set_timing(0.0, 1, 0.0, 1);
    else
      env.cmd.set_timing(0.3, 5, 0.2, 3);
    env.sink.set_ready(env.rng.chance(0.5) ? 1.0 : 0.6);

    const std::vector<int> stale = used_rows(memory, kCopyFirst, kCopyLast);
    expect(stale.empty(), format("round %d: rows %s beyond the new split hold words before SET_SPLIT %d", n,
                                 row_list(stale).c_str(), kNewSplit));
    *round = EvacRound{};
    round->number = n;
    round->row = bucket_row.at(kLastVrf);
    round->half = env.rng.range(0, 1);
    round->slot = memory.first_used_slot(round->half, round->row);
    expect(round->slot >= 0, format("round %d: the bucket of VRF %u in row %d is empty", n, kLastVrf, round->row));
    round->bit_a = env.rng.range(0, L3Backdoor::kSlotBits - 1);
    do round->bit_b = env.rng.range(0, L3Backdoor::kSlotBits - 1);
    while (round->bit_b == round->bit_a);
    const L3Backdoor::Row saved[2] = {memory.row_word(0, round->row), memory.row_word(1, round->row)};

    // SET_SPLIT and the two audits back to back, none waiting for a receipt
    const uint16_t epoch = env.model.epoch();
    round->split_cookie = env.next_cookie();
    round->armed = true;
    const uint64_t sent = env.cycle();
    auto split = env.send(kc::cmd_set_split(kNewSplit, round->split_cookie));
    auto first = audit(kCopyFirst, kCopyLast);
    auto second = audit(kCopyFirst, kCopyLast);
    const std::pair<CommandPtr, const char*> queued[] = {
        {split, "SET_SPLIT 3008"}, {first, "the first AUDIT behind it"}, {second, "the second AUDIT behind it"}};
    for (const auto& [command, what] : queued)
      if (!await_receipt(env, command, sent + kReceiptBound))
        throw TestFail(format("round %d: %s got no receipt in the %llu cycles from cycle %llu to %llu (route word "
                              "broken in cycle %llu, copy rows %s now)",
                              n, what, (unsigned long long)kReceiptBound, (unsigned long long)sent,
                              (unsigned long long)env.cycle(), (unsigned long long)round->fired_cycle,
                              row_list(used_rows(memory, kCopyFirst, kCopyLast)).c_str()));

    // the move pass must have met the broken word after its first copy
    const kc::Receipt got = receipt_log(env, split)->got;
    const uint32_t split_reg = env.read(KC_REG_LPM_SPLIT) & 0x1fff;
    const std::string flip = round->fired ? format("the route word was broken in cycle %llu with copies in rows %s",
                                                   (unsigned long long)round->fired_cycle,
                                                   row_list(round->copies_at_flip).c_str())
                                          : std::string("no copy row was written");
    expect(round->fired && got.code == rc::kUncorrectable && got.epoch == epoch && split_reg == kOldSplit,
           format("round %d: the set-up did not hit the move pass: SET_SPLIT %d answered %s with epoch 0x%x and "
                  "LPM_SPLIT reads %u, expected UNCORRECTABLE with epoch 0x%x and %d; %s",
                  n, kNewSplit, code_name(got.code), got.epoch, split_reg, epoch, kOldSplit, flip.c_str()));

    // what must hold: the copy rows empty when the receipt shows, and every audit behind it finding them empty
    std::vector<std::string> issues;
    if (!round->copies_at_receipt.empty())
      issues.push_back(format("rows %s beyond the new split still held words when the SET_SPLIT receipt showed in "
                              "cycle %llu (written empty in cycle %s)",
                              row_list(round->copies_at_receipt).c_str(), (unsigned long long)round->shown_cycle,
                              round->cleared_cycle == kNever ? "never so far"
                                                             : std::to_string(round->cleared_cycle).c_str()));
    const maint::AuditResult want = expected_l3(env, bucket_row, kCopyFirst, kCopyLast);
    const std::pair<CommandPtr, const char*> audits[] = {{first, "first"}, {second, "second"}};
    for (const auto& [command, which] : audits) {
      const maint::AuditResult seen = maint::audit_result(env.sb, command);
      if (seen.beat() != want.beat())
        issues.push_back(format("the %s AUDIT of L3 rows %d to %d behind the SET_SPLIT (receipt in cycle %llu) "
                                "returned %s, the model's routes give %s",
                                which, kCopyFirst, kCopyLast, (unsigned long long)receipt_log(env, command)->taken,
                                maint::describe(seen).c_str(), maint::describe(want).c_str()));
    }

    // the word is whole again, and the failed move wrote nothing into the bucket it could not copy
    memory.l3_flip(round->half, round->row, round->slot, round->bit_a, round->bit_b);
    env.model.clear_table_faults();
    if (memory.row_word(0, round->row) != saved[0] || memory.row_word(1, round->row) != saved[1])
      issues.push_back(format("the failed SET_SPLIT wrote row %d, the bucket it could not copy", round->row));
    aim(true);

    // later commands complete within the bound: an audit of the copy rows, then a next-hop change of one route
    auto later = audit(kCopyFirst, kCopyLast);
    const uint64_t later_sent = env.cycle();
    if (!await_receipt(env, later, later_sent + kReceiptBound)) {
      issues.push_back(format("a later AUDIT sent in cycle %llu got no receipt by cycle %llu",
                              (unsigned long long)later_sent, (unsigned long long)env.cycle()));
    } else {
      const maint::AuditResult seen = maint::audit_result(env.sb, later);
      if (seen.beat() != want.beat())
        issues.push_back(format("a later AUDIT of L3 rows %d to %d returned %s, the model's routes give %s",
                                kCopyFirst, kCopyLast, maint::describe(seen).c_str(), maint::describe(want).c_str()));
    }
    kc::Route& changed = routes[env.rng.range(0, kVrfs - 1)];
    changed.nexthop = static_cast<uint16_t>(changed.nexthop % 0xfffe + 1);
    auto modify = lpm_insert(env, changed);
    const uint64_t modify_sent = env.cycle();
    if (!await_receipt(env, modify, modify_sent + kReceiptBound))
      issues.push_back(format("a later LPM_INSERT sent in cycle %llu got no receipt by cycle %llu",
                              (unsigned long long)modify_sent, (unsigned long long)env.cycle()));
    else if (receipt_log(env, modify)->got.code != rc::kOk)
      issues.push_back(format("a later LPM_INSERT of VRF %u answered %s", changed.vrf,
                              code_name(receipt_log(env, modify)->got.code)));
    aim(true);

    std::printf("lpm_evac_audit round %d: route word of row %d half %d slot %d broken in cycle %llu after copies in "
                "rows %s; SET_SPLIT receipt shown in cycle %llu with copy rows %s; copies written empty in cycle "
                "%s\n",
                n, round->row, round->half, round->slot, (unsigned long long)round->fired_cycle,
                row_list(round->copies_at_flip).c_str(), (unsigned long long)round->shown_cycle,
                row_list(round->copies_at_receipt).c_str(),
                round->cleared_cycle == kNever ? "never" : std::to_string(round->cleared_cycle).c_str());
    if (!issues.empty()) {
      std::string text = format("round %d: ", n);
      for (size_t i = 0; i < issues.size(); ++i) text += (i ? "; " : "") + issues[i];
      throw TestFail(text);
    }
  }
  round->armed = false;

  // with every word whole the same move succeeds in a commit of its own; the audits queued behind it run after its
  // settle, which leaves the copies beyond the new split and the old buckets written empty
  env.cmd.set_timing(0.3, 5, 0.2, 3);
  env.sink.set_ready(0.8);
  const uint16_t before = env.model.epoch();
  const uint64_t sent = env.cycle();
  auto move = env.send(kc::cmd_set_split(kNewSplit, env.next_cookie()));
  auto whole = audit(kOldSplit, kCopyLast);
  auto vacated = audit(kOldSplit, kNewSplit - 1);
  for (const auto& command : {move, whole, vacated})
    expect(await_receipt(env, command, sent + kReceiptBound),
           format("the final SET_SPLIT %d or an AUDIT behind it got no receipt in %llu cycles", kNewSplit,
                  (unsigned long long)kReceiptBound));
  const kc::Receipt moved = receipt_log(env, move)->got;
  expect(moved.code == rc::kOk && moved.epoch == static_cast<uint16_t>(before + 1),
         format("SET_SPLIT %d with every word whole answered %s with epoch 0x%x, expected OK with epoch 0x%x",
                kNewSplit, code_name(moved.code), moved.epoch, (before + 1) & 0xffff));
  env.expect_reg(KC_REG_LPM_SPLIT, kNewSplit, 0x1fff);
  // every route now lies beyond the new split and inside the rows of the first audit
  const maint::AuditResult want_whole = maint::audit_lpm(env.model, maint::kTableL3, 0, 0);
  const maint::AuditResult got_whole = maint::audit_result(env.sb, whole);
  const maint::AuditResult got_vacated = maint::audit_result(env.sb, vacated);
  expect(got_whole.beat() == want_whole.beat(),
         format("after the move, the AUDIT of L3 rows %d to %d returned %s, the model's routes give %s", kOldSplit,
                kCopyLast, maint::describe(got_whole).c_str(), maint::describe(want_whole).c_str()));
  expect(got_vacated.beat() == maint::AuditResult{}.beat(),
         format("after the move, the AUDIT of the vacated rows %d to %d returned %s, expected no live slot",
                kOldSplit, kNewSplit - 1, maint::describe(got_vacated).c_str()));
  env.run(1500);

  std::printf("lpm_evac_audit: %d rounds, %llu lookups hit routes\n", kRounds, (unsigned long long)counts.lpm_hit);
  expect(counts.lpm_hit > 2000, format("only %llu lookups hit routes", (unsigned long long)counts.lpm_hit));
  env.on_cycle = nullptr;
  env.sink.on_visible = shown_before;
  env.sb.extra_command = nullptr;
  finish(env);
}

const TestRegistrar registrar{
    {"lpm_evac_audit", lpm_evac_audit, 600000},
};

}  // namespace
}  // namespace tb
