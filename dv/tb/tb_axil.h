#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "Vkc_alpm.h"
#include "tb_util.h"

namespace tb {

struct AxiOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t resp = 0;
  bool done = false;
  bool aborted = false;
  uint64_t issued = kNever;
  uint64_t aw = kNever;
  uint64_t w = kNever;
  uint64_t ar = kNever;
  uint64_t first_response = kNever;
  uint64_t finished = kNever;
  // lowest value an EPOCH read may return, known when it was queued
  uint32_t floor = 0;
  // cycle in which the slave holds both address and data (or the read address)
  uint64_t accepted() const { return write ? (aw == kNever || w == kNever ? kNever : std::max(aw, w)) : ar; }
};
using AxiOpPtr = std::shared_ptr<AxiOp>;

// one read and one write in flight, each channel with its own random gaps and ready delays
class AxilMaster {
 public:
  explicit AxilMaster(Rng& rng) : rng_(rng) {}

  AxiOpPtr write(uint16_t addr, uint32_t data) {
    auto op = std::make_shared<AxiOp>();
    op->write = true;
    op->addr = addr;
    op->data = data;
    write_queue_.push_back(op);
    return op;
  }

  AxiOpPtr read(uint16_t addr) {
    auto op = std::make_shared<AxiOp>();
    op->addr = addr;
    read_queue_.push_back(op);
    return op;
  }

  void set_timing(double response_ready, int max_gap, int max_skew) {
    response_ready_ = response_ready;
    max_gap_ = max_gap;
    max_skew_ = max_skew;
  }

  void abort_all() {
    for (auto* queue : {&write_queue_, &read_queue_}) {
      for (auto& op : *queue) op->aborted = true;
      queue->clear();
    }
    if (write_) write_->aborted = true;
    if (read_) read_->aborted = true;
    write_.reset();
    read_.reset();
    write_gap_ = read_gap_ = 0;
    b_pending_ = r_pending_ = false;
  }

  bool busy() const { return write_ || read_ || !write_queue_.empty() || !read_queue_.empty(); }
  bool write_in_flight() const { return write_ != nullptr; }
  const AxiOp* current_read() const { return read_.get(); }
  std::string describe() const {
    std::string text;
    if (write_)
      text += format("write of 0x%04x (aw %lld, w %lld) ", write_->addr, (long long)write_->aw, (long long)write_->w);
    if (read_) text += format("read of 0x%04x (ar %lld) ", read_->addr, (long long)read_->ar);
    text += format("%zu writes and %zu reads queued", write_queue_.size(), read_queue_.size());
    return text;
  }
  uint64_t last_progress() const { return last_progress_; }

  std::function<void(const AxiOp&)> on_done;

  void drive(Vkc_alpm* top, bool rst_n) {
    if (!rst_n) {
      top->s_axi_awvalid = 0;
      top->s_axi_wvalid = 0;
      top->s_axi_bready = 0;
      top->s_axi_arvalid = 0;
      top->s_axi_rready = 0;
      return;
    }

    // write channel
    if (!write_ && !write_queue_.empty() && write_gap_ == 0) {
      write_ = write_queue_.front();
      write_queue_.pop_front();
      aw_delay_ = rng_.range(0, max_skew_);
      w_delay_ = rng_.range(0, max_skew_);
    }
    aw_valid_ = write_ && write_->aw == kNever && aw_delay_ == 0;
    w_valid_ = write_ && write_->w == kNever && w_delay_ == 0;
    b_ready_ = write_ && write_->accepted() != kNever && rng_.chance(response_ready_);
    top->s_axi_awvalid = aw_valid_;
    top->s_axi_awaddr = write_ ? write_->addr : static_cast<uint16_t>(rng_.u32());
    top->s_axi_awprot = rng_.u8() & 7;
    top->s_axi_wvalid = w_valid_;
    top->s_axi_wdata = write_ ? write_->data : rng_.u32();
    top->s_axi_wstrb = rng_.u8() & 0xf;
    top->s_axi_bready = b_ready_;

    // read channel
    if (!read_ && !read_queue_.empty() && read_gap_ == 0) {
      read_ = read_queue_.front();
      read_queue_.pop_front();
      ar_delay_ = rng_.range(0, max_skew_);
    }
    ar_valid_ = read_ && read_->ar == kNever && ar_delay_ == 0;
    r_ready_ = read_ && read_->ar != kNever && rng_.chance(response_ready_);
    top->s_axi_arvalid = ar_valid_;
    top->s_axi_araddr = read_ ? read_->addr : static_cast<uint16_t>(rng_.u32());
    top->s_axi_arprot = rng_.u8() & 7;
    top->s_axi_rready = r_ready_;
  }

  // returns a protocol complaint about the slave, empty when none
  std::string observe(const Vkc_alpm* top, uint64_t cycle) {
    std::string error;

    // response stability
    if (b_pending_ && (!top->s_axi_bvalid || top->s_axi_bresp != b_resp_))
      error = "bvalid dropped or bresp changed before bready";
    if (r_pending_ && (!top->s_axi_rvalid || top->s_axi_rdata != r_data_ || top->s_axi_rresp != r_resp_))
      error = "rvalid dropped or rdata/rresp changed before rready";
    b_pending_ = r_pending_ = false;

    if (top->s_axi_bvalid && (!write_ || write_->accepted() == kNever))
      error = "bvalid without an accepted write address and data";
    if (top->s_axi_rvalid && (!read_ || read_->ar == kNever)) error = "rvalid without an accepted read address";

    if (write_) {
      if (write_->issued == kNever) write_->issued = cycle;
      if (top->s_axi_bvalid && write_->accepted() != kNever) {
        if (write_->first_response == kNever) write_->first_response = cycle;
        if (b_ready_) {
          write_->resp = top->s_axi_bresp;
          finish(write_, cycle);
          write_.reset();
          write_gap_ = rng_.range(0, max_gap_);
        } else {
          b_pending_ = true;
          b_resp_ = top->s_axi_bresp;
        }
      }
      if (write_ && aw_valid_ && top->s_axi_awready) {
        write_->aw = cycle;
        last_progress_ = cycle;
      }
      if (write_ && w_valid_ && top->s_axi_wready) {
        write_->w = cycle;
        last_progress_ = cycle;
      }
      if (aw_delay_ > 0) --aw_delay_;
      if (w_delay_ > 0) --w_delay_;
    } else if (write_gap_ > 0) {
      --write_gap_;
    }

    if (read_) {
      if (read_->issued == kNever) read_->issued = cycle;
      if (top->s_axi_rvalid && read_->ar != kNever) {
        if (read_->first_response == kNever) read_->first_response = cycle;
        if (r_ready_) {
          read_->data = top->s_axi_rdata;
          read_->resp = top->s_axi_rresp;
          finish(read_, cycle);
          read_.reset();
          read_gap_ = rng_.range(0, max_gap_);
        } else {
          r_pending_ = true;
          r_data_ = top->s_axi_rdata;
          r_resp_ = top->s_axi_rresp;
        }
      }
      if (read_ && ar_valid_ && top->s_axi_arready) {
        read_->ar = cycle;
        last_progress_ = cycle;
      }
      if (ar_delay_ > 0) --ar_delay_;
    } else if (read_gap_ > 0) {
      --read_gap_;
    }
    return error;
  }

  // what was driven this cycle
  bool aw_valid() const { return aw_valid_; }
  bool w_valid() const { return w_valid_; }
  bool ar_valid() const { return ar_valid_; }

 private:
  void finish(const AxiOpPtr& op, uint64_t cycle) {
    op->done = true;
    op->finished = cycle;
    last_progress_ = cycle;
    if (on_done) on_done(*op);
  }

  Rng& rng_;
  std::deque<AxiOpPtr> write_queue_, read_queue_;
  AxiOpPtr write_, read_;
  double response_ready_ = 1.0;
  int max_gap_ = 0;
  int max_skew_ = 0;
  int write_gap_ = 0, read_gap_ = 0;
  int aw_delay_ = 0, w_delay_ = 0, ar_delay_ = 0;
  bool aw_valid_ = false, w_valid_ = false, b_ready_ = false;
  bool ar_valid_ = false, r_ready_ = false;
  bool b_pending_ = false, r_pending_ = false;
  uint8_t b_resp_ = 0, r_resp_ = 0;
  uint32_t r_data_ = 0;
  uint64_t last_progress_ = 0;
};

}  // namespace tb
