#pragma once

#include <cstdint>

#include "Vkc_alpm.h"
#include "tb_regs.h"
#include "tb_util.h"
#include "verilated.h"

namespace tb {

// a cycle is driven and sampled with clk low and closed by the rising edge, so a handshake
// belongs to the cycle in which it was sampled
class ClockReset {
 public:
  ClockReset(VerilatedContext* context, Vkc_alpm* top) : context_(context), top_(top) {}

  void power_up() {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    context_->timeInc(1);
  }

  // a release takes effect in the next cycle opened
  void set_reset(bool asserted) {
    pending_rst_n_ = !asserted;
    if (!asserted && !rst_n_) rise_cycle_ = cycle_;
  }

  void open_cycle() {
    if (!pending_rst_n_ && rst_n_ && ++resets_ == 1) first_reset_cycle_ = cycle_;
    rst_n_ = pending_rst_n_;
    top_->rst_n = rst_n_;
    top_->clk = 0;
  }

  void settle() {
    top_->eval();
    context_->timeInc(1);
  }

  void close_cycle() {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  uint64_t cycle() const { return cycle_; }
  bool rst_n() const { return rst_n_; }
  int resets() const { return resets_; }
  // a synchronizer that powers up low gives the flops behind it no reset edge, so the outputs keep
  // their random power-up state until the clock runs. the ports are checked from the third edge of
  // the first reset, and assertions from the first edge, because every checker waits for a reset
  // that it has seen itself
  bool power_up_settled() const { return resets_ > 1 || (resets_ == 1 && cycle_ > first_reset_cycle_ + 1); }
  uint64_t rise_cycle() const { return rise_cycle_; }

  // the synchronizer holds the logic in reset up to the second edge after rst_n rises
  bool internal_reset() const { return !rst_n_ || rise_cycle_ == kNever || cycle_ < rise_cycle_ + 2; }
  bool out_of_reset_for(uint64_t cycles) const { return !internal_reset() && cycle_ >= rise_cycle_ + 2 + cycles; }
  // first cycle after the sweep, as seen from the ports
  uint64_t sweep_end() const { return rise_cycle_ == kNever ? kNever : rise_cycle_ + 2 + kInitSweepCycles; }

 private:
  VerilatedContext* context_;
  Vkc_alpm* top_;
  uint64_t cycle_ = 0;
  bool rst_n_ = true;
  bool pending_rst_n_ = true;
  int resets_ = 0;
  uint64_t first_reset_cycle_ = kNever;
  uint64_t rise_cycle_ = kNever;
};

}  // namespace tb
