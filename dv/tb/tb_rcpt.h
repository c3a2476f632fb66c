#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "Vkc_alpm.h"
#include "tb_util.h"

namespace tb {

// hold() keeps tready low until released
class RcptSink {
 public:
  explicit RcptSink(Rng& rng) : rng_(rng) {}

  void set_ready(double chance) { ready_chance_ = chance; }
  void hold(bool on) { hold_ = on; }
  bool held() const { return hold_; }

  void clear() {
    pending_ = false;
    head_seen_ = false;
  }

  uint64_t last_progress() const { return last_progress_; }

  // first cycle the head receipt is visible, and its handshake
  std::function<void(uint64_t beat, uint64_t cycle)> on_visible;
  std::function<void(uint64_t beat, bool last, uint64_t visible, uint64_t cycle)> on_receipt;

  void drive(Vkc_alpm* top, bool rst_n) {
    ready_ = rst_n && !hold_ && rng_.chance(ready_chance_);
    top->m_axis_rcpt_tready = ready_;
  }

  std::string observe(const Vkc_alpm* top, uint64_t cycle) {
    std::string error;
    const bool valid = top->m_axis_rcpt_tvalid;
    if (pending_ && (!valid || top->m_axis_rcpt_tdata != data_ || top->m_axis_rcpt_tlast != last_))
      error = "receipt tvalid dropped or tdata/tlast changed before tready";
    pending_ = false;
    if (!valid) return error;
    if (!head_seen_) {
      head_seen_ = true;
      visible_ = cycle;
      if (on_visible) on_visible(top->m_axis_rcpt_tdata, cycle);
    }
    if (ready_) {
      head_seen_ = false;
      last_progress_ = cycle;
      if (on_receipt) on_receipt(top->m_axis_rcpt_tdata, top->m_axis_rcpt_tlast, visible_, cycle);
    } else {
      pending_ = true;
      data_ = top->m_axis_rcpt_tdata;
      last_ = top->m_axis_rcpt_tlast;
    }
    return error;
  }

 private:
  Rng& rng_;
  double ready_chance_ = 1.0;
  bool hold_ = false;
  bool ready_ = false;
  bool pending_ = false;
  bool head_seen_ = false;
  uint64_t data_ = 0;
  bool last_ = false;
  uint64_t visible_ = 0;
  uint64_t last_progress_ = 0;
};

}  // namespace tb
