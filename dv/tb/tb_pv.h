#pragma once

#include <cstdint>
#include <functional>

#include "Vkc_alpm.h"
#include "kc_model.h"
#include "tb_util.h"

namespace tb {

struct Lookup {
  kc::Pv pv;
  uint8_t profile = 0;
};

inline void pack_pv(const kc::Pv& pv, Vkc_alpm* top) {
  uint32_t words[16] = {};
  for (int n = 0; n < 64; ++n) {
    const int low_bit = 504 - 8 * n;
    words[low_bit >> 5] |= static_cast<uint32_t>(pv.bytes[n]) << (low_bit & 31);
  }
  for (int w = 0; w < 16; ++w) top->pv_data[w] = words[w];
}

// pv_valid is a level, so a vector offered while pv_ready is low is dropped
class PvDriver {
 public:
  using Source = std::function<bool(Rng&, Lookup&)>;

  explicit PvDriver(Rng& rng) : rng_(rng) { tag_ = static_cast<uint16_t>(rng_.u32()); }

  void set_source(Source source, double load) {
    source_ = std::move(source);
    load_ = load;
  }
  void set_load(double load) { load_ = load; }
  void stop() {
    source_ = nullptr;
    load_ = 0.0;
  }
  bool running() const { return source_ != nullptr && load_ > 0.0; }

  void drive(Vkc_alpm* top) {
    offered_ = false;
    if (source_ && rng_.chance(load_)) offered_ = source_(rng_, current_);
    if (offered_) {
      pack_pv(current_.pv, top);
      top->pv_profile = current_.profile & 63;
      top->pv_tag = tag_;
      top->pv_valid = 1;
      return;
    }
    kc::Pv noise;
    for (auto& b : noise.bytes) b = rng_.u8();
    pack_pv(noise, top);
    top->pv_profile = rng_.u8() & 63;
    top->pv_tag = static_cast<uint16_t>(rng_.u32());
    top->pv_valid = 0;
  }

  // true when the vector driven this cycle was accepted
  bool observe(const Vkc_alpm* top, Lookup& accepted, uint16_t& tag) {
    if (!offered_) return false;
    if (!top->pv_ready) {
      ++ignored_;
      return false;
    }
    accepted = current_;
    tag = tag_;
    ++tag_;
    ++accepted_count_;
    return true;
  }

  uint64_t accepted_count() const { return accepted_count_; }
  uint64_t ignored() const { return ignored_; }

 private:
  Rng& rng_;
  Source source_;
  double load_ = 0.0;
  bool offered_ = false;
  Lookup current_;
  uint16_t tag_ = 0;
  uint64_t accepted_count_ = 0;
  uint64_t ignored_ = 0;
};

}  // namespace tb
