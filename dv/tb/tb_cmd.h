#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "Vkc_alpm.h"
#include "tb_util.h"

namespace tb {

struct Command {
  std::vector<uint64_t> beats;
  uint64_t first_beat = kNever;
  uint64_t last_beat = kNever;
  size_t accepted = 0;
  bool answered = false;
  bool aborted = false;
};
using CommandPtr = std::shared_ptr<Command>;

// tvalid drops only after a handshake, so a gap falls between commands or between beats
class CmdDriver {
 public:
  explicit CmdDriver(Rng& rng) : rng_(rng) {}

  void set_timing(double gap_chance, int max_gap, double drop_chance, int max_drop) {
    gap_chance_ = gap_chance;
    max_gap_ = max_gap;
    drop_chance_ = drop_chance;
    max_drop_ = max_drop;
  }

  CommandPtr push(std::vector<uint64_t> beats) {
    auto command = std::make_shared<Command>();
    command->beats = std::move(beats);
    queue_.push_back(command);
    return command;
  }

  void abort_all() {
    for (auto& command : queue_) command->aborted = true;
    queue_.clear();
    beat_ = 0;
    idle_ = 0;
  }

  bool busy() const { return !queue_.empty(); }
  size_t pending() const { return queue_.size(); }
  uint64_t last_progress() const { return last_progress_; }
  uint64_t beats_accepted() const { return beats_accepted_; }
  bool mid_command() const { return !queue_.empty() && beat_ > 0; }
  CommandPtr in_progress() const { return mid_command() ? queue_.front() : nullptr; }

  std::function<void(const CommandPtr&, uint64_t)> on_start;
  std::function<void(const CommandPtr&, uint64_t)> on_complete;

  void drive(Vkc_alpm* top, bool rst_n) {
    valid_ = rst_n && !queue_.empty() && idle_ == 0;
    top->s_axis_cmd_tvalid = valid_;
    if (valid_) {
      const auto& beats = queue_.front()->beats;
      top->s_axis_cmd_tdata = beats[beat_];
      top->s_axis_cmd_tlast = beat_ + 1 == beats.size();
    } else {
      top->s_axis_cmd_tdata = rng_.u64();
      top->s_axis_cmd_tlast = rng_.u8() & 1;
    }
  }

  void observe(const Vkc_alpm* top, uint64_t cycle) {
    if (!valid_) {
      if (idle_ > 0) --idle_;
      return;
    }
    if (!top->s_axis_cmd_tready) return;
    auto command = queue_.front();
    if (beat_ == 0) {
      command->first_beat = cycle;
      if (on_start) on_start(command, cycle);
    }
    ++beats_accepted_;
    last_progress_ = cycle;
    ++beat_;
    command->accepted = beat_;
    if (beat_ < command->beats.size()) {
      idle_ = rng_.chance(drop_chance_) ? rng_.range(1, max_drop_) : 0;
      return;
    }
    command->last_beat = cycle;
    queue_.pop_front();
    beat_ = 0;
    idle_ = rng_.chance(gap_chance_) ? rng_.range(1, max_gap_) : 0;
    if (on_complete) on_complete(command, cycle);
  }

 private:
  Rng& rng_;
  std::deque<CommandPtr> queue_;
  size_t beat_ = 0;
  int idle_ = 0;
  bool valid_ = false;
  double gap_chance_ = 0.0;
  int max_gap_ = 1;
  double drop_chance_ = 0.0;
  int max_drop_ = 1;
  uint64_t last_progress_ = 0;
  uint64_t beats_accepted_ = 0;
};

}  // namespace tb
