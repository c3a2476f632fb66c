#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vkc_alpm.h"
#include "kc_model.h"
#include "tb_axil.h"
#include "tb_clock.h"
#include "tb_cmd.h"
#include "tb_pv.h"
#include "tb_rcpt.h"
#include "tb_regs.h"
#include "tb_scoreboard.h"
#include "tb_util.h"
#include "verilated.h"

namespace tb {

// the block under test with its drivers, checkers and reference model
class Env {
 public:
  Env(VerilatedContext* context, uint64_t seed)
      : rng(mix_seed(seed, 1)),
        context_(context),
        top_(new Vkc_alpm{context, "top"}),
        clock_(context, top_.get()),
        pv_rng_(mix_seed(seed, 2)),
        axi_rng_(mix_seed(seed, 3)),
        cmd_rng_(mix_seed(seed, 4)),
        sink_rng_(mix_seed(seed, 5)),
        pv(pv_rng_),
        axi(axi_rng_),
        cmd(cmd_rng_),
        sink(sink_rng_),
        sb(model) {
    cookie_ = static_cast<uint16_t>(rng.u32());
    sink.on_visible = [this](uint64_t beat, uint64_t cycle) { sb.receipt_visible(beat, cycle); };
    sink.on_receipt = [this](uint64_t beat, bool last, uint64_t visible, uint64_t cycle) {
      if (verbose)
        std::printf("%8llu receipt %016llx, shown from %llu\n", (unsigned long long)cycle, (unsigned long long)beat,
                    (unsigned long long)visible);
      sb.receipt(beat, last, visible, cycle);
    };
    cmd.on_start = [this](const CommandPtr& command, uint64_t cycle) {
      if (verbose)
        std::printf("%8llu command start %016llx, %zu beats\n", (unsigned long long)cycle,
                    (unsigned long long)command->beats[0], command->beats.size());
      sb.command_started();
    };
    cmd.on_complete = [this](const CommandPtr& command, uint64_t cycle) {
      if (verbose) {
        std::printf("%8llu command", (unsigned long long)cycle);
        for (uint64_t beat : command->beats) std::printf(" %016llx", (unsigned long long)beat);
        std::printf("\n");
      }
      sb.command_done(command, cycle);
    };
    axi.on_done = [this](const AxiOp& op) { register_seen(op); };
    sb.in_progress = [this] { return cmd.in_progress(); };
    clock_.power_up();
  }

  ~Env() { top_->final(); }

  Rng rng;
  bool verbose = false;
  // called at the start of every cycle, for background traffic
  std::function<void()> on_cycle;

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vkc_alpm> top_;
  ClockReset clock_;
  Rng pv_rng_, axi_rng_, cmd_rng_, sink_rng_;

 public:
  kc::Model model;
  PvDriver pv;
  AxilMaster axi;
  CmdDriver cmd;
  RcptSink sink;
  Scoreboard sb;

  uint64_t cycle() const { return clock_.cycle(); }
  const ClockReset& clock() const { return clock_; }
  const Vkc_alpm& top() const { return *top_; }
  // the block itself, for a test's memory backdoor (tb_backdoor.h) only
  Vkc_alpm* dut() { return top_.get(); }
  void set_cycle_budget(uint64_t cycles) { budget_ = cycles; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }

  // one clock cycle with every check
  void step() {
    Vkc_alpm* top = top_.get();
    if (on_cycle) on_cycle();
    clock_.open_cycle();
    const bool rst_n = clock_.rst_n();
    pv.drive(top);
    axi.drive(top, rst_n);
    cmd.drive(top, rst_n);
    sink.drive(top, rst_n);
    clock_.settle();
    const uint64_t now = clock_.cycle();
    if (!clock_.power_up_settled()) {
      if (context_->gotError())
        throw TestFail(format("assertion failed in the RTL in cycle %llu", (unsigned long long)now));
      clock_.close_cycle();
      return;
    }

    check_reset_outputs(now);
    check_sweep_gating(now);

    std::string complaint = sink.observe(top, now);
    if (!complaint.empty()) throw TestFail(complaint);
    complaint = axi.observe(top, now);
    if (!complaint.empty()) throw TestFail(complaint);
    uint32_t words[6];
    for (int w = 0; w < 6; ++w) words[w] = top->res_record[w];
    sb.result_cycle(top->res_valid, top->res_tag, words, now);
    Lookup lookup;
    uint16_t tag = 0;
    if (pv.observe(top, lookup, tag)) sb.accept(lookup, tag, now);
    cmd.observe(top, now);
    sb.end_cycle(now);
    watchdog(now);
    if (context_->gotError())
      throw TestFail(format("assertion failed in the RTL in cycle %llu", (unsigned long long)now));
    clock_.close_cycle();
    if (clock_.cycle() > budget_) throw TestFail("cycle budget exhausted");
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  void wait_until(const std::function<bool()>& done, uint64_t timeout, const std::string& what) {
    const uint64_t limit = cycle() + timeout;
    while (!done()) {
      if (cycle() >= limit) throw TestFail("timed out waiting for " + what);
      step();
    }
  }

  // reset
  void assert_reset() {
    clock_.set_reset(true);
    cmd.abort_all();
    axi.abort_all();
    sink.clear();
    sb.reset();
    pv_high_ = false;
    init_rise_low_ = 0;
    init_rise_high_ = kNever;
  }

  void release_reset() {
    clock_.set_reset(false);
    sb.set_sweep_end(cycle() + 2 + kInitSweepCycles);
  }

  // reset, sweep and the default traffic shape
  void start() {
    pv.stop();
    assert_reset();
    run(rng.range(4, 8));
    release_reset();
    default_timing();
    wait_init();
    const uint32_t irq = read(reg::kIrqStatus);
    if (irq != reg::kIrqInitDone) throw TestFail(format("IRQ_STATUS 0x%08x after the sweep, expected 0x8", irq));
  }

  void default_timing() {
    axi.set_timing(0.7, 3, 2);
    cmd.set_timing(0.3, 5, 0.2, 3);
    sink.set_ready(0.8);
    sink.hold(false);
  }

  // polls STATUS until init_done and checks when the sweep ended
  void wait_init() {
    const uint64_t end = clock_.sweep_end();
    for (;;) {
      if (cycle() + 80 < end) {
        run(rng.range(16, 40));
        auto op = axi.read(reg::kStatus);
        wait_op(op, 64, "a STATUS read during the sweep");
        if ((op->data & reg::kStatusInitDone) && op->finished + kSweepSlack < end)
          throw TestFail(format("STATUS.init_done already set in cycle %llu, the sweep ends in cycle %llu",
                                (unsigned long long)op->finished, (unsigned long long)end));
        continue;
      }
      auto op = axi.read(reg::kStatus);
      wait_op(op, 5000, "a STATUS read at the end of the sweep");
      if (op->data & reg::kStatusInitDone) break;
      if (cycle() > end + 64) throw TestFail("STATUS.init_done still clear 64 cycles after the sweep");
    }
    if (init_rise_low_ > end + kSweepSlack || init_rise_high_ + kSweepSlack < end)
      throw TestFail(format("STATUS.init_done rose between cycles %llu and %llu, expected in cycle %llu",
                            (unsigned long long)init_rise_low_, (unsigned long long)init_rise_high_,
                            (unsigned long long)end));
  }

  // registers
  AxiOpPtr wait_op(const AxiOpPtr& op, uint64_t timeout, const std::string& what) {
    wait_until([&] { return op->done; }, timeout, what);
    return op;
  }

  AxiOpPtr read_async(uint16_t addr) {
    auto op = axi.read(addr);
    op->floor = sb.epoch_low();
    return op;
  }

  uint32_t read(uint16_t addr, uint8_t resp = reg::kOkay) {
    auto op = wait_op(read_async(addr), 20000, format("a read of 0x%04x", addr));
    if (op->resp != resp) throw TestFail(format("read of 0x%04x answered %u, expected %u", addr, op->resp, resp));
    return op->data;
  }

  void write(uint16_t addr, uint32_t data, uint8_t resp = reg::kOkay) {
    auto op = wait_op(axi.write(addr, data), 20000, format("a write of 0x%04x", addr));
    if (op->resp != resp) throw TestFail(format("write of 0x%04x answered %u, expected %u", addr, op->resp, resp));
  }

  void expect_reg(uint16_t addr, uint32_t want, uint32_t mask = 0xffffffffu) {
    const uint32_t got = read(addr);
    if ((got & mask) != (want & mask))
      throw TestFail(format("register 0x%04x reads 0x%08x, expected 0x%08x (mask 0x%08x)", addr, got, want, mask));
  }

  // profile and range checker through the window
  AxiOpPtr write_profile(int index, const kc::Profile& profile) {
    const auto words = profile.window_words();
    for (int w = 0; w < 30; ++w) write(reg::win_data(w), words[w]);
    auto ctrl = axi.write(reg::kWinCtrl, reg::win_ctrl(reg::kWinOpProfile, index));
    sb.profile_write(index, profile, ctrl);
    wait_op(ctrl, 20000, "the WIN_CTRL write");
    if (ctrl->resp != reg::kOkay) throw TestFail("WIN_CTRL write answered with an error");
    return ctrl;
  }

  AxiOpPtr write_range(int index, const kc::RangeCfg& range) {
    write(reg::win_data(0), static_cast<uint32_t>(range.low) | (static_cast<uint32_t>(range.high) << 16));
    write(reg::win_data(1), (range.enable ? 1u << 31 : 0u) | (range.pv_byte & 63u));
    auto ctrl = axi.write(reg::kWinCtrl, reg::win_ctrl(reg::kWinOpRange, index));
    sb.range_write(index, range, ctrl);
    wait_op(ctrl, 20000, "the WIN_CTRL write");
    if (ctrl->resp != reg::kOkay) throw TestFail("WIN_CTRL write answered with an error");
    return ctrl;
  }

  // commands
  uint16_t next_cookie() { return cookie_++; }
  CommandPtr send(std::vector<uint64_t> beats) { return cmd.push(std::move(beats)); }
  CommandPtr insert(const kc::EmKey& key, uint32_t result, bool is_static = false) {
    return send(kc::cmd_em_insert(key, result & 0xffffff, is_static, next_cookie()));
  }
  CommandPtr remove(const kc::EmKey& key) { return send(kc::cmd_em_delete(key, next_cookie())); }

  void wait_commands(uint64_t timeout = 400000) {
    wait_until([&] { return !cmd.busy() && sb.receipts_outstanding() == 0; }, timeout, "outstanding receipts");
  }

  const ReceiptLog& receipt_of(const CommandPtr& command) {
    for (auto it = sb.receipts().rbegin(); it != sb.receipts().rend(); ++it)
      if (it->command == command) return *it;
    throw TestFail("no receipt for a command that should have one");
  }

  // lookups
  void lookups(PvDriver::Source source, double load) { pv.set_source(std::move(source), load); }
  void drain_lookups() {
    pv.stop();
    wait_until([&] { return sb.lookups_idle(); }, 200, "results of the vectors in flight");
  }
  // no lookup, command or register access left, and a few idle cycles for the counters
  void quiesce() {
    drain_lookups();
    wait_commands();
    wait_until([&] { return !axi.busy(); }, 20000, "register accesses");
    run(4);
  }

  // counter snapshot with the harness totals that bound it
  struct Snapshot {
    std::array<uint64_t, cnt::kCount> values{};
    uint64_t accepted = 0;
    Tally low, high;
  };

  Snapshot snapshot() {
    Snapshot s;
    auto op = wait_op(axi.write(reg::kCntSnapshot, 1), 20000, "the CNT_SNAPSHOT write");
    if (op->resp != reg::kOkay) throw TestFail("CNT_SNAPSHOT write answered with an error");
    s.accepted = op->accepted();
    s.low = sb.tally_at(s.accepted - 2);
    s.high = sb.tally_at(s.accepted);
    for (int k = 0; k < cnt::kCount; ++k) {
      const uint64_t low = read(reg::cnt_lo(k));
      const uint64_t high = read(reg::cnt_hi(k));
      s.values[k] = low | (high << 32);
    }
    return s;
  }

 private:
  static constexpr uint64_t kSweepSlack = 2;

  // the bound is taken by the next command, so a test writes it with no command in flight
  void register_seen(const AxiOp& op) {
    if (op.write && op.resp == reg::kOkay && op.addr == reg::kCuckooBound) {
      if (cmd.busy() || sb.receipts_outstanding() > 0)
        throw TestFail("CUCKOO_BOUND written while commands were in flight");
      model.set_cuckoo_bound(static_cast<int>(op.data));
    }
    if (op.write || op.resp != reg::kOkay) return;
    if (op.addr == reg::kEpoch) {
      const uint32_t value = op.data & 0xffff;
      if (value < op.floor || value > sb.epoch_sent())
        throw TestFail(format("EPOCH read %u in cycle %llu, committed epoch was between %u and %u", value,
                              (unsigned long long)op.finished, op.floor, sb.epoch_sent()));
      sb.epoch_read(value, op.finished);
    }
    if (op.addr == reg::kStatus) {
      if (op.data & reg::kStatusInitDone) {
        sb.init_done_read(op.finished);
        init_rise_high_ = std::min(init_rise_high_, op.finished);
      } else if (op.ar != kNever) {
        init_rise_low_ = std::max(init_rise_low_, op.ar);
      }
    }
  }

  void check_reset_outputs(uint64_t now) {
    const Vkc_alpm* top = top_.get();
    if (clock_.internal_reset()) {
      const bool any = top->pv_ready || top->res_valid || top->irq || top->m_axis_rcpt_tvalid || top->s_axi_bvalid ||
                       top->s_axi_rvalid || top->s_axis_cmd_tready || top->s_axi_awready || top->s_axi_wready ||
                       top->s_axi_arready;
      if (any)
        throw TestFail(
            format("an output is high in cycle %llu while the block is in reset (pv_ready %d res_valid %d "
                   "irq %d rcpt_tvalid %d bvalid %d rvalid %d cmd_tready %d awready %d wready %d "
                   "arready %d)",
                   (unsigned long long)now, top->pv_ready, top->res_valid, top->irq, top->m_axis_rcpt_tvalid,
                   top->s_axi_bvalid, top->s_axi_rvalid, top->s_axis_cmd_tready, top->s_axi_awready, top->s_axi_wready,
                   top->s_axi_arready));
      return;
    }
    if (top->pv_ready) pv_high_ = true;
    if (pv_high_ && !top->pv_ready) throw TestFail(format("pv_ready fell in cycle %llu", (unsigned long long)now));
    if (!top->pv_ready && now >= clock_.rise_cycle() + 4)
      throw TestFail(format("pv_ready still low in cycle %llu, rst_n rose in cycle %llu", (unsigned long long)now,
                            (unsigned long long)clock_.rise_cycle()));
  }

  // during the sweep only ID, VERSION and STATUS reads may be taken
  void check_sweep_gating(uint64_t now) {
    const Vkc_alpm* top = top_.get();
    if (clock_.resets() == 0 || clock_.internal_reset()) return;
    if (now + kSweepSlack >= clock_.sweep_end()) return;
    if (top->s_axis_cmd_tready)
      throw TestFail(format("s_axis_cmd_tready high in cycle %llu during the init sweep", (unsigned long long)now));
    if (top->s_axi_awready || top->s_axi_wready)
      throw TestFail(format("awready or wready high in cycle %llu during the init sweep", (unsigned long long)now));
    const AxiOp* read_op = axi.current_read();
    if (top->s_axi_arready && axi.ar_valid() && read_op && read_op->addr != reg::kId &&
        read_op->addr != reg::kVersion && read_op->addr != reg::kStatus)
      throw TestFail(format("read of 0x%04x accepted in cycle %llu during the init sweep", read_op->addr,
                            (unsigned long long)now));
  }

  // a channel with work pending must move within the limit
  void watchdog(uint64_t now) {
    if (sink.held() != held_) {
      held_ = sink.held();
      hold_changed_ = now;
    }
    const bool commands_pending = cmd.busy() || sb.receipts_outstanding() > 0;
    if (!commands_pending || held_) command_wait_ = now;
    if (!axi.busy()) axi_wait_ = now;
    uint64_t base = std::max({cmd.last_progress(), sink.last_progress(), hold_changed_, command_wait_});
    if (clock_.rise_cycle() != kNever) base = std::max(base, clock_.rise_cycle());
    if (now > base + watchdog_)
      throw TestFail(
          format("watchdog: no command beat or receipt moved for %llu cycles (cycle %llu, %zu commands "
                 "queued, %zu receipts outstanding)",
                 (unsigned long long)watchdog_, (unsigned long long)now, cmd.pending(), sb.receipts_outstanding()));
    uint64_t axi_base = std::max(axi.last_progress(), axi_wait_);
    if (clock_.rise_cycle() != kNever) axi_base = std::max(axi_base, clock_.rise_cycle());
    if (now > axi_base + watchdog_)
      throw TestFail(format("watchdog: register access stuck for %llu cycles (cycle %llu): ",
                            (unsigned long long)watchdog_, (unsigned long long)now) +
                     axi.describe());
  }

  uint16_t cookie_ = 0;
  uint64_t budget_ = 2000000;
  uint64_t watchdog_ = 5000;
  bool pv_high_ = false;
  bool held_ = false;
  uint64_t hold_changed_ = 0;
  uint64_t command_wait_ = 0;
  uint64_t axi_wait_ = 0;
  uint64_t init_rise_low_ = 0;
  uint64_t init_rise_high_ = kNever;
};

}  // namespace tb
