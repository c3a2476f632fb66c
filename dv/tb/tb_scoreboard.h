#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "kc_model.h"
#include "tb_axil.h"
#include "tb_cmd.h"
#include "tb_pv.h"
#include "tb_regs.h"
#include "tb_util.h"

namespace tb {

// init_miss expectation of one parse vector
enum class Init { kNo, kYes, kEither };

struct InFlight {
  Lookup lookup;
  uint16_t tag = 0;
  uint64_t accepted = 0;
  Init init = Init::kNo;
  uint32_t epoch_low = 0;
  uint32_t epoch_high = 0;
};

// one expected beat after a receipt header, compared where care is set
struct TailBeat {
  uint64_t want = 0;
  uint64_t care = ~uint64_t(0);
};

struct ReceiptLog {
  kc::Receipt got;
  kc::Receipt want;
  CommandPtr command;
  uint64_t visible = 0;
  uint64_t taken = 0;
};

// running totals of the events the block counts
struct Tally {
  uint64_t results = 0;
  uint64_t em_hits = 0;
  uint64_t stash_hits = 0;
  uint64_t lpm_hits = 0;
  uint64_t acl_hits = 0;
  uint64_t ecc_corrected = 0;
  uint64_t ecc_uncorrectable = 0;
  uint64_t commands_sent = 0;
  uint64_t commands_started = 0;
  uint64_t ok_sent = 0;
  std::array<uint64_t, rc::kCodes> receipts{};
};

class Scoreboard {
 public:
  explicit Scoreboard(kc::Model& model) : model_(model) { clear(); }

  // a reset empties the block and every expectation
  void reset() {
    model_.reset();
    clear();
  }
  void set_sweep_end(uint64_t cycle) { sweep_end_ = cycle; }

  // profile and range-checker writes through WIN_CTRL
  void profile_write(int index, const kc::Profile& value, const AxiOpPtr& ctrl) {
    ConfigWrite w;
    w.range = false;
    w.index = index;
    w.old_profile = profiles_[index];
    w.new_profile = value;
    w.ctrl = ctrl;
    config_log_.push_back(w);
    profiles_[index] = value;
    model_.set_profile(index, value);
  }

  void range_write(int index, const kc::RangeCfg& value, const AxiOpPtr& ctrl) {
    ConfigWrite w;
    w.range = true;
    w.index = index;
    w.old_range = ranges_[index];
    w.new_range = value;
    w.ctrl = ctrl;
    config_log_.push_back(w);
    ranges_[index] = value;
    model_.set_range(index, value);
  }

  const kc::Profile& profile(int index) const { return profiles_[index]; }
  const kc::RangeCfg& range(int index) const { return ranges_[index]; }

  // lookups
  void accept(const Lookup& lookup, uint16_t tag, uint64_t cycle) {
    InFlight f;
    f.lookup = lookup;
    f.tag = tag;
    f.accepted = cycle;
    if (sweep_end_ != kNever && cycle + kSweepSlack < sweep_end_)
      f.init = Init::kYes;
    else if (sweep_end_ == kNever || cycle >= sweep_end_ + kSweepSlack || cycle >= init_done_seen_)
      f.init = Init::kNo;
    else
      f.init = Init::kEither;
    f.epoch_low = epoch_low_;
    f.epoch_high = epoch_sent_ + epoch_slack;
    in_flight_.push_back(f);
  }

  void result_cycle(bool valid, uint16_t tag, const uint32_t* words, uint64_t cycle) {
    const bool due = !in_flight_.empty() && in_flight_.front().accepted + kLatency == cycle;
    if (!in_flight_.empty() && in_flight_.front().accepted + kLatency < cycle)
      throw TestFail(format("result of the vector accepted in cycle %llu never came",
                            (unsigned long long)in_flight_.front().accepted));
    if (valid && !due)
      throw TestFail(
          format("res_valid in cycle %llu with no vector accepted 22 cycles earlier", (unsigned long long)cycle));
    if (!due) return;
    InFlight f = in_flight_.front();
    in_flight_.pop_front();
    if (!valid)
      throw TestFail(format("no res_valid 22 cycles after the vector with tag 0x%04x (accepted in cycle %llu)", f.tag,
                            (unsigned long long)f.accepted));
    if (tag != f.tag)
      throw TestFail(format("res_tag 0x%04x, expected 0x%04x (accepted in cycle %llu)", tag, f.tag,
                            (unsigned long long)f.accepted));
    const kc::Record got = kc::Record::unpack(words);
    check_record(f, got, cycle);
    prune_config_log();
  }

  // commands and receipts
  void command_started() { ++tally_.commands_started; }

  void command_done(const CommandPtr& command, uint64_t cycle) {
    if (!command->answered) apply(command);
    ++tally_.commands_sent;
    (void)cycle;
  }

  // the command whose beats are being sent, so that a malformed one may be answered early
  std::function<CommandPtr()> in_progress;

  // a receipt is compared as soon as it shows, and its epoch then bounds later stamps
  void receipt_visible(uint64_t beat, uint64_t cycle) {
    if (tail_left_ > 0) return;
    const kc::Receipt got = kc::Receipt::unpack(beat);
    head_notice_ = kc::is_notice(got);
    long_notice_ = !head_notice_ && notice_beats && notice_beats(got) > 0;
    if (long_notice_) {
      head_notice_ = true;
      notice_cycle_ = cycle;
      epoch_low_ = std::max<uint32_t>(epoch_low_, got.epoch);
      return;
    }
    if (head_notice_) {
      const std::string error = model_.notice(got);
      if (!error.empty()) throw TestFail(format("cycle %llu: ", (unsigned long long)cycle) + error);
      notices_.push_back({got, cycle});
      if (on_notice) on_notice(got);
      epoch_low_ = std::max<uint32_t>(epoch_low_, got.epoch);
      return;
    }
    if (expected_.empty()) answer_early();
    if (expected_.empty())
      throw TestFail(format("receipt 0x%016llx with no command outstanding", (unsigned long long)beat));
    if (expected_.front().deferred) resolve(expected_.front(), got);
    compare(got, expected_.front().want);
    for (auto& w : moves_)
      if (w.command == expected_.front().command) w.end = cycle;
    epoch_low_ = std::max<uint32_t>(epoch_low_, got.epoch);
  }

  void receipt(uint64_t beat, bool last, uint64_t visible, uint64_t cycle) {
    if (tail_left_ > 0) {
      receipt_tail(beat, last, cycle);
      return;
    }
    const kc::Receipt got = kc::Receipt::unpack(beat);
    if (long_notice_) {
      head_notice_ = false;
      long_notice_ = false;
      if (last) throw TestFail(format("notice 0x%016llx with tlast on its header", (unsigned long long)beat));
      tail_head_ = got;
      tail_notice_ = true;
      tail_want_.clear();
      tail_got_.clear();
      tail_left_ = notice_beats(got);
      tail_log_ = {got, got, nullptr, visible, cycle};
      return;
    }
    if (!last && (head_notice_ || expected_.empty() || expected_.front().tail.empty()))
      throw TestFail(format("receipt 0x%016llx without tlast", (unsigned long long)beat));
    if (head_notice_) {
      head_notice_ = false;
      if (got.code < rc::kCodes) ++tally_.receipts[got.code];
      receipts_.push_back({got, got, nullptr, visible, cycle});
      return;
    }
    if (expected_.empty())
      throw TestFail(format("receipt 0x%016llx with no command outstanding", (unsigned long long)beat));
    Expected e = expected_.front();
    expected_.pop_front();
    compare(got, e.want);
    if (!e.tail.empty()) {
      if (last)
        throw TestFail(format("receipt 0x%016llx with tlast on its header, %zu more beats expected",
                              (unsigned long long)beat, e.tail.size()));
      tail_head_ = got;
      tail_notice_ = false;
      tail_want_ = e.tail;
      tail_got_.clear();
      tail_left_ = e.tail.size();
      tail_log_ = {got, e.want, e.command, visible, cycle};
      return;
    }
    if (got.code < rc::kCodes) ++tally_.receipts[got.code];
    receipts_.push_back({got, e.want, e.command, visible, cycle});
  }

  // receipts of more than one beat: a command answer whose expected beats come with it, or a notice
  // with beats after its header, checked by on_long_notice once the last beat is taken
  std::function<size_t(const kc::Receipt&)> notice_beats;
  std::function<std::string(const kc::Receipt&, const std::vector<uint64_t>&, uint64_t)> on_long_notice;
  // commands the test answers itself; returns false to leave the command to the model
  std::function<bool(const std::vector<uint64_t>&, kc::Receipt&, std::vector<TailBeat>&)> extra_command;
  // every command is taken with its receipt, in the order of the receipts
  bool defer_commands = false;
  // the block's receipt header while extra_command resolves a deferred command, else null
  const kc::Receipt* resolving() const { return resolving_; }
  // epochs a result may carry beyond those of the commands sent, for commits the block makes on its own
  uint32_t epoch_slack = 0;
  // beats after the header of the receipts taken so far, by receipt index
  const std::vector<std::pair<size_t, std::vector<uint64_t>>>& receipt_tails() const { return tails_; }
  // epoch moved by a commit outside the command stream, once the model has taken it
  void model_advanced() {
    epoch_sent_ = static_cast<uint16_t>(model_.epoch() + open_commits_);
    check_parked();
  }

  // register reads that bound the stamp of later vectors
  void epoch_read(uint32_t value, uint64_t cycle) {
    epoch_low_ = std::max<uint32_t>(epoch_low_, value & 0xffff);
    (void)cycle;
  }
  void init_done_read(uint64_t cycle) { init_done_seen_ = std::min(init_done_seen_, cycle); }

  void end_cycle(uint64_t cycle) {
    history_.push_back({cycle, tally_});
    while (history_.size() > 256) history_.pop_front();
  }

  // totals at the end of the given cycle
  Tally tally_at(uint64_t cycle) const {
    if (history_.empty() || history_.front().first > cycle) throw TestFail("counter history too short");
    Tally t;
    for (const auto& h : history_)
      if (h.first <= cycle) t = h.second;
    return t;
  }
  const Tally& tally() const { return tally_; }

  bool idle() const { return in_flight_.empty() && expected_.empty() && parked_.empty(); }
  bool lookups_idle() const { return in_flight_.empty() && parked_.empty(); }

  // rehash notices in arrival order, with the cycle each one showed
  struct Notice {
    kc::Receipt receipt;
    uint64_t cycle = 0;
  };
  const std::vector<Notice>& notices() const { return notices_; }
  const Notice* find_notice(uint16_t cookie, uint8_t code) const {
    for (const auto& n : notices_)
      if (n.receipt.cookie == cookie && n.receipt.code == code) return &n;
    return nullptr;
  }
  size_t receipts_outstanding() const { return expected_.size() + (tail_left_ > 0 ? 1 : 0); }
  const std::vector<ReceiptLog>& receipts() const { return receipts_; }
  const ReceiptLog* find_receipt(uint16_t cookie) const {
    for (auto it = receipts_.rbegin(); it != receipts_.rend(); ++it)
      if (it->got.cookie == cookie) return &*it;
    return nullptr;
  }
  uint32_t epoch_sent() const { return epoch_sent_; }
  uint32_t epoch_low() const { return epoch_low_; }
  uint32_t last_result_epoch() const { return last_epoch_; }

  // ecc counts per the model, off by default because it walks the candidate rows
  void track_ecc(bool on) { track_ecc_ = on; }

  // optional observer of every rehash notice, called with the model at the notice's row boundary
  std::function<void(const kc::Receipt&)> on_notice;

  // optional observer of every checked result
  std::function<void(const InFlight&, const kc::Record&)> on_result;

  struct Stats {
    uint64_t results = 0, init_miss = 0, em_hits = 0, em_misses = 0, stash_hits = 0, em_errors = 0;
    uint64_t ambiguous_config = 0, ambiguous_init = 0;
    // lookups of entries that a running chain moves, and those of them answered from the stash
    uint64_t moving_lookups = 0, moving_stash = 0;
  };
  const Stats& stats() const { return stats_; }

 private:
  static constexpr uint64_t kSweepSlack = 2;

  struct Expected {
    kc::Receipt want;
    CommandPtr command;
    bool deferred = false;
    std::vector<TailBeat> tail;
  };

  kc::Receipt run_command(const std::vector<uint64_t>& beats, const kc::Receipt* seen, std::vector<TailBeat>& tail) {
    tail.clear();
    kc::Receipt want;
    resolving_ = seen;
    const bool taken = extra_command && extra_command(beats, want, tail);
    resolving_ = nullptr;
    if (taken) return want;
    return model_.command(beats, seen);
  }

  void receipt_tail(uint64_t beat, bool last, uint64_t cycle) {
    tail_got_.push_back(beat);
    --tail_left_;
    if (last != (tail_left_ == 0))
      throw TestFail(format("receipt beat %zu of 0x%016llx has tlast %d", tail_got_.size(),
                            (unsigned long long)tail_head_.pack(), last));
    const TailBeat& want = tail_notice_ ? TailBeat{beat, 0} : tail_want_[tail_got_.size() - 1];
    if ((beat ^ want.want) & want.care)
      throw TestFail(format("receipt beat %zu of 0x%016llx is 0x%016llx, the model expects 0x%016llx (mask 0x%016llx)",
                            tail_got_.size(), (unsigned long long)tail_head_.pack(), (unsigned long long)beat,
                            (unsigned long long)want.want, (unsigned long long)want.care));
    if (tail_left_ > 0) return;
    if (tail_notice_) {
      const std::string error = on_long_notice ? on_long_notice(tail_head_, tail_got_, notice_cycle_)
                                               : std::string("a notice no test expects");
      if (!error.empty()) throw TestFail(format("cycle %llu: ", (unsigned long long)cycle) + error);
      notices_.push_back({tail_head_, notice_cycle_});
      model_advanced();
    }
    if (tail_head_.code < rc::kCodes) ++tally_.receipts[tail_head_.code];
    tails_.push_back({receipts_.size(), tail_got_});
    receipts_.push_back(tail_log_);
  }

  // a result whose epoch the model has not reached, checked once the receipt that commits it is seen
  struct Parked {
    InFlight f;
    kc::Record got;
    bool init_miss = false;
    std::string where;
  };

  struct MoveWindow {
    CommandPtr command;
    std::vector<kc::EmKey> keys;
    uint64_t end = kNever;
  };

  struct ConfigWrite {
    bool range = false;
    int index = 0;
    kc::Profile old_profile{}, new_profile{};
    kc::RangeCfg old_range{}, new_range{};
    AxiOpPtr ctrl;
  };

  enum class Era { kOld, kNew, kEither };

  bool deferred_waiting() const {
    for (const auto& e : expected_)
      if (e.deferred) return true;
    return false;
  }

  void apply(const CommandPtr& command) {
    // outcomes that depend on placement or on earlier deferred commands are taken with the receipt
    if (defer_commands || model_.loose() || deferred_waiting() || model_.needs_receipt(command->beats)) {
      command->answered = true;
      expected_.push_back({kc::Receipt{}, command, true, {}});
      ++open_commits_;
      epoch_sent_ = static_cast<uint16_t>(model_.epoch() + open_commits_);
      return;
    }
    kc::Receipt want;
    std::vector<TailBeat> tail;
    try {
      want = run_command(command->beats, nullptr, tail);
    } catch (const std::exception& e) {
      throw TestFail(std::string("model rejected a command: ") + e.what());
    }
    command->answered = true;
    expected_.push_back({want, command, false, tail});
    const auto& moved = model_.last_trace().moved;
    if (!moved.empty()) moves_.push_back({command, moved, kNever});
    epoch_sent_ = want.epoch;
    if (want.code == rc::kOk) ++tally_.ok_sent;
  }

  // an unknown opcode shows at beat 0 and a long command at its last required beat, so their
  // receipts may come before tlast
  void answer_early() {
    const CommandPtr command = in_progress ? in_progress() : nullptr;
    if (!command || command->answered) return;
    const uint64_t head = command->beats[0];
    const size_t known = std::max<size_t>(1, kc::command_beats(head));
    if (command->beats.size() < known || command->accepted < known) return;
    apply(command);
    if (!expected_.back().deferred && expected_.back().want.code != rc::kBadCommand)
      throw TestFail("a receipt came before tlast for a command the model accepts");
  }

  void resolve(Expected& e, const kc::Receipt& got) {
    try {
      e.want = run_command(e.command->beats, &got, e.tail);
    } catch (const std::exception& error) {
      throw TestFail(std::string("model rejected a command: ") + error.what());
    }
    e.deferred = false;
    const auto& moved = model_.last_trace().moved;
    if (!moved.empty()) moves_.push_back({e.command, moved, kNever});
    --open_commits_;
    epoch_sent_ = static_cast<uint16_t>(model_.epoch() + open_commits_);
    if (e.want.code == rc::kOk) ++tally_.ok_sent;
    if (e.command->accepted < e.command->beats.size() && e.want.code != rc::kBadCommand)
      throw TestFail("a receipt came before tlast for a command the model accepts");
    check_parked();
  }

  // epochs ahead of the model by less than half the range are not committed yet
  bool ahead(uint16_t epoch) const {
    const uint16_t gap = static_cast<uint16_t>(epoch - model_.epoch());
    return gap != 0 && gap < 0x8000;
  }

  void check_parked() {
    while (!parked_.empty() && !ahead(parked_.front().got.epoch)) {
      const Parked p = parked_.front();
      parked_.pop_front();
      const std::string message = model_check(p.f, p.init_miss, p.got);
      if (!message.empty())
        throw TestFail("result differs from the model: " + message + " (" + p.where + ", got " +
                       kc::to_string(p.got) + ")");
      if (track_ecc_ && !p.init_miss) {
        const auto counts = model_.lookup_ecc_counts(p.f.lookup.pv, p.f.lookup.profile, p.got.epoch);
        tally_.ecc_corrected += counts.first;
        tally_.ecc_uncorrectable += counts.second;
      }
    }
  }

  static void compare(const kc::Receipt& got, const kc::Receipt& want) {
    if (got == want) return;
    throw TestFail(
        format("receipt op 0x%02x code %u cookie 0x%04x epoch %u info 0x%04x, model expects op 0x%02x "
               "code %u cookie 0x%04x epoch %u info 0x%04x",
               got.opcode, got.code, got.cookie, got.epoch, got.info, want.opcode, want.code, want.cookie, want.epoch,
               want.info));
  }

  void clear() {
    in_flight_.clear();
    expected_.clear();
    config_log_.clear();
    moves_.clear();
    moving_.clear();
    parked_.clear();
    notices_.clear();
    head_notice_ = false;
    long_notice_ = false;
    tail_left_ = 0;
    tails_.clear();
    open_commits_ = 0;
    recent_.clear();
    history_.clear();
    for (auto& p : profiles_) p = kc::Profile{};
    for (auto& r : ranges_) r = kc::RangeCfg{};
    tally_ = Tally{};
    epoch_low_ = 0;
    epoch_sent_ = 0;
    last_epoch_ = 0;
    saw_clean_ = false;
    init_done_seen_ = kNever;
    sweep_end_ = kNever;
  }

  void apply(const ConfigWrite& w, bool use_new) {
    if (w.range)
      model_.set_range(w.index, use_new ? w.new_range : w.old_range);
    else
      model_.set_profile(w.index, use_new ? w.new_profile : w.old_profile);
  }

  void restore_config() {
    for (const auto& w : config_log_) {
      if (w.range)
        model_.set_range(w.index, ranges_[w.index]);
      else
        model_.set_profile(w.index, profiles_[w.index]);
    }
  }

  // a write whose bvalid came before every vector still in the pipe is final
  void prune_config_log() {
    while (!config_log_.empty()) {
      const auto& ctrl = config_log_.front().ctrl;
      if (ctrl->first_response == kNever) break;
      if (!in_flight_.empty() && in_flight_.front().accepted < ctrl->first_response) break;
      config_log_.pop_front();
    }
  }

  std::string model_check(const InFlight& f, bool init, const kc::Record& got) {
    try {
      return model_.check(f.lookup.pv, f.lookup.profile, init, got, moving_);
    } catch (const std::exception& e) {
      throw TestFail(std::string("model check threw: ") + e.what());
    }
  }

  // check against the profile and range settings the vector may have used
  std::string check_config(const InFlight& f, bool init, const kc::Record& got) {
    if (config_log_.empty()) return model_check(f, init, got);
    std::vector<Era> eras;
    std::vector<size_t> open;
    for (size_t i = 0; i < config_log_.size(); ++i) {
      const auto& ctrl = config_log_[i].ctrl;
      Era era = Era::kOld;
      if (ctrl->first_response != kNever && f.accepted >= ctrl->first_response)
        era = Era::kNew;
      else if (ctrl->accepted() != kNever && f.accepted >= ctrl->accepted())
        era = Era::kEither;
      // more than four open writes at once never happens with one write channel
      if (era == Era::kEither && open.size() == 4) era = Era::kNew;
      if (era == Era::kEither) open.push_back(i);
      eras.push_back(era);
    }
    if (!open.empty()) ++stats_.ambiguous_config;
    std::string first;
    for (unsigned combo = 0; combo < (1u << open.size()); ++combo) {
      for (auto it = config_log_.rbegin(); it != config_log_.rend(); ++it) apply(*it, false);
      size_t k = 0;
      for (size_t i = 0; i < config_log_.size(); ++i) {
        bool use_new = eras[i] == Era::kNew;
        if (eras[i] == Era::kEither) use_new = (combo >> k++) & 1;
        if (use_new) apply(config_log_[i], true);
      }
      std::string message = model_check(f, init, got);
      if (message.empty()) {
        restore_config();
        return "";
      }
      if (first.empty()) first = message;
    }
    restore_config();
    return first;
  }

  void check_record(const InFlight& f, const kc::Record& got, uint64_t cycle) {
    const std::string where = format("tag 0x%04x accepted in cycle %llu (result cycle %llu, profile %u)", f.tag,
                                     (unsigned long long)f.accepted, (unsigned long long)cycle, f.lookup.profile);
    if (got.profile != f.lookup.profile)
      throw TestFail(format("record profile %u, vector had %u: ", got.profile, f.lookup.profile) + where);

    // epoch stamp
    if (got.epoch < f.epoch_low || got.epoch > f.epoch_high)
      throw TestFail(format("record epoch %u outside the committed epoch at entry [%u, %u]: ", got.epoch, f.epoch_low,
                            f.epoch_high) +
                     where);
    if (got.epoch < last_epoch_)
      throw TestFail(format("record epoch %u below the previous result's %u: ", got.epoch, last_epoch_) + where);
    while (!recent_.empty() && recent_.front().first + kLatency < f.accepted) recent_.pop_front();
    if (!recent_.empty() && recent_.front().second + 1 < got.epoch)
      throw TestFail(format("epochs %u and %u within one pipe length: ", recent_.front().second, got.epoch) + where);
    recent_.push_back({f.accepted, got.epoch});
    last_epoch_ = got.epoch;

    // init sweep
    Init init = f.init;
    if (init == Init::kEither && saw_clean_) init = Init::kNo;
    if (init == Init::kEither) ++stats_.ambiguous_init;
    const bool init_miss = init == Init::kEither ? got.init_miss : init == Init::kYes;
    if (got.init_miss != init_miss)
      throw TestFail(format("init_miss %d, expected %d: ", got.init_miss, init_miss) + where);
    if (!got.init_miss) saw_clean_ = true;

    // entries moved by a command whose run may overlap the lookup, from its first beat to its receipt
    while (!moves_.empty() && moves_.front().end != kNever && moves_.front().end < f.accepted) moves_.pop_front();
    moving_.clear();
    for (const auto& w : moves_) {
      const uint64_t start = w.command->first_beat;
      if (start != kNever && f.accepted + kLatency >= start && f.accepted <= w.end)
        moving_.insert(moving_.end(), w.keys.begin(), w.keys.end());
    }
    if (!moving_.empty() && !got.init_miss) {
      const kc::EmKey key = kc::em_key(model_.profile(f.lookup.profile), f.lookup.pv);
      if (std::find(moving_.begin(), moving_.end(), key) != moving_.end()) {
        ++stats_.moving_lookups;
        if (got.em_stash) ++stats_.moving_stash;
      }
    }

    // answer
    if (!got.init_miss && (ahead(got.epoch) || !parked_.empty())) {
      if (!config_log_.empty()) throw TestFail("a profile write overlaps a rehash, which the checker cannot follow");
      parked_.push_back({f, got, init_miss, where});
    }
    const std::string message = parked_.empty() ? check_config(f, init_miss, got) : "";
    if (!message.empty())
      throw TestFail("result differs from the model: " + message + " (" + where + ", got " + kc::to_string(got) + ")");

    // statistics and counted events
    ++stats_.results;
    ++tally_.results;
    if (got.init_miss) ++stats_.init_miss;
    if (got.em_valid && !got.em_hit) ++stats_.em_misses;
    if (got.em_hit) ++stats_.em_hits, ++tally_.em_hits;
    if (got.em_stash) ++stats_.stash_hits, ++tally_.stash_hits;
    if (got.em_err) ++stats_.em_errors;
    if (got.lpm_hit) ++tally_.lpm_hits;
    if (got.acl_hit) ++tally_.acl_hits;
    // a parked result is counted when its epoch is committed in the model
    if (track_ecc_ && !got.init_miss && parked_.empty()) {
      const auto counts = model_.lookup_ecc_counts(f.lookup.pv, f.lookup.profile, got.epoch);
      tally_.ecc_corrected += counts.first;
      tally_.ecc_uncorrectable += counts.second;
    }
    if (on_result) on_result(f, got);
    if ((stats_.results & 511) == 0) model_.retire_before(static_cast<uint16_t>(last_epoch_));
  }

  kc::Model& model_;
  const kc::Receipt* resolving_ = nullptr;
  std::deque<InFlight> in_flight_;
  std::deque<Expected> expected_;
  std::deque<ConfigWrite> config_log_;
  std::deque<MoveWindow> moves_;
  std::vector<kc::EmKey> moving_;
  std::deque<std::pair<uint64_t, uint32_t>> recent_;
  std::deque<std::pair<uint64_t, Tally>> history_;
  std::vector<ReceiptLog> receipts_;
  std::deque<Parked> parked_;
  std::vector<Notice> notices_;
  bool head_notice_ = false;
  bool long_notice_ = false;
  uint64_t notice_cycle_ = 0;
  size_t tail_left_ = 0;
  bool tail_notice_ = false;
  kc::Receipt tail_head_;
  std::vector<TailBeat> tail_want_;
  std::vector<uint64_t> tail_got_;
  ReceiptLog tail_log_;
  std::vector<std::pair<size_t, std::vector<uint64_t>>> tails_;
  uint32_t open_commits_ = 0;
  std::array<kc::Profile, 64> profiles_;
  std::array<kc::RangeCfg, 16> ranges_;
  Tally tally_;
  Stats stats_;
  uint32_t epoch_low_ = 0;
  uint32_t epoch_sent_ = 0;
  uint32_t last_epoch_ = 0;
  bool saw_clean_ = false;
  bool track_ecc_ = false;
  uint64_t init_done_seen_ = kNever;
  uint64_t sweep_end_ = kNever;
};

}  // namespace tb
