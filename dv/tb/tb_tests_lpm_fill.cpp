#include <chrono>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "tb_common.h"
#include "tb_tests.h"

namespace tb {
namespace {

constexpr uint64_t kNominalIpv4 = 131072;
constexpr uint64_t kFillTarget = 111412;
constexpr int kTxnInserts = 64;

// the realistic ipv4 mix of the allocation policy: half /24, 40% /16 to /23, 2% /8 to /15, 8% /25 to /32
int mix_length(Rng& rng) {
  const int pick = rng.range(0, 99);
  if (pick < 50) return 24;
  if (pick < 90) return rng.range(16, 23);
  if (pick < 92) return rng.range(8, 15);
  return rng.range(25, 32);
}

// ipv4 routes of one vrf in transactions of 64 inserts, until the first insert that is refused
void lpm_fill_ipv4_top(Env& env) {
  env.start();
  ResultCounts counts;
  auto t = table_setup(env, counts);
  env.cmd.set_timing(0.0, 1, 0.0, 1);
  env.sink.set_ready(1.0);
  env.set_watchdog(50000);

  // every L3 row back to ipv4 buckets
  auto split = env.send(kc::cmd_set_split(6144, env.next_cookie()));
  env.wait_commands();
  expect(env.receipt_of(split).got.code == rc::kOk && env.model.split() == 6144,
         "SET_SPLIT 6144 over empty tables was refused");

  const uint16_t vrf = 0x3c5;
  t->vrfs = {vrf};
  t->random_share = 0.1;

  std::unordered_set<uint64_t> planned;
  std::unordered_map<const Command*, kc::Route> inserts;
  size_t scanned = 0;
  uint64_t held = 0;
  bool refused = false;
  uint8_t refusal = rc::kOk;
  std::string refusal_text;

  // receipts arrive in command order, so the count stops at the first refusal
  auto take_receipts = [&] {
    const auto& receipts = env.sb.receipts();
    for (; scanned < receipts.size(); ++scanned) {
      const ReceiptLog& log = receipts[scanned];
      if (log.command && uint8_t(log.command->beats[0] >> 56) == op::kCommit)
        expect(log.got.code == rc::kOk,
               format("COMMIT answered code %u in cycle %llu", log.got.code, (unsigned long long)log.taken));
      auto found = inserts.find(log.command.get());
      if (found == inserts.end()) continue;
      const kc::Route r = found->second;
      inserts.erase(found);
      if (refused) continue;
      if (log.got.code == rc::kOk) {
        ++held;
        if (t->routes.size() < 4096)
          t->routes.push_back(r);
        else
          t->routes[env.rng.range(0, t->routes.size() - 1)] = r;
        continue;
      }
      refused = true;
      refusal = log.got.code;
      refusal_text = format("%u.%u.%u.%u/%d in cycle %llu", unsigned(r.address >> 24) & 255,
                            unsigned(r.address >> 16) & 255, unsigned(r.address >> 8) & 255, unsigned(r.address) & 255,
                            r.length, (unsigned long long)log.taken);
    }
  };

  const auto wall_start = std::chrono::steady_clock::now();
  auto elapsed = [&] { return std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count(); };
  const uint64_t start = env.cycle();
  uint64_t sent = 0, next_report = 1024;
  while (!refused) {
    env.send(kc::cmd_begin(false, env.next_cookie()));
    for (int n = 0; n < kTxnInserts; ++n) {
      kc::Route r;
      do {
        r = make_route(false, vrf, mix_length(env.rng), env.rng.u32(), static_cast<uint16_t>(env.rng.u32()));
      } while (!planned.insert(uint64_t(r.length) << 32 | r.address).second);
      inserts[lpm_insert(env, r).get()] = r;
      ++sent;
      throttle(env, 16);
      take_receipts();
    }
    env.send(kc::cmd_commit(env.next_cookie()));
    if (held >= next_report) {
      const double rate = held / elapsed();
      std::printf("lpm_fill_ipv4_top: %llu routes in %llu cycles and %.0f s, %.1f routes/s, %.1f cycles a route, "
                  "%.0f s projected to %llu routes\n",
                  (unsigned long long)held, (unsigned long long)(env.cycle() - start), elapsed(), rate,
                  double(env.cycle() - start) / held, kFillTarget / rate, (unsigned long long)kFillTarget);
      std::fflush(stdout);
      next_report = next_report < 8192 ? next_report * 2 : next_report + 8192;
    }
    expect(sent < 2 * kNominalIpv4, format("no refusal after %llu inserts", (unsigned long long)sent));
  }
  env.wait_commands(2000000);
  take_receipts();

  // a quiet stretch over the full table, checked by the scoreboard
  const uint64_t hits = counts.lpm_hit;
  env.run(4000);
  std::printf("lpm_fill_ipv4_top: first refusal %s with %llu routes held, %.1f%% of nominal, after %llu cycles "
              "and %.0f s\n",
              refusal_text.c_str(), (unsigned long long)held, 100.0 * held / kNominalIpv4,
              (unsigned long long)(env.cycle() - start), elapsed());
  expect(refusal == rc::kTableFull,
         format("the first refusal, of %s, answered code %u instead of TABLE_FULL", refusal_text.c_str(), refusal));
  expect(held >= kFillTarget, format("the first TABLE_FULL came with %llu routes held, below %llu (85%% of %llu)",
                                     (unsigned long long)held, (unsigned long long)kFillTarget,
                                     (unsigned long long)kNominalIpv4));
  expect(env.model.route_count() >= held,
         format("the model holds %zu routes and the receipts %llu", env.model.route_count(), (unsigned long long)held));
  expect(counts.lpm_hit - hits > 1000, "too few lookups hit the filled table");
  expect(env.model.unpredicted().txn_too_large == 0, "TXN_TOO_LARGE in a fill of 64-insert transactions");
}

const TestRegistrar registrar{
    {"lpm_fill_ipv4_top", lpm_fill_ipv4_top, 200000000},
};

}  // namespace
}  // namespace tb
