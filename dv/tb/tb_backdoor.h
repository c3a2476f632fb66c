#pragma once

// backdoor into the L3 table memory of the ALPM engine, for fault cases and for locating rows. Expected values never
// come from here. The harness build makes the memories public (dv/tb/harness.vlt), so the RTL is unchanged.
//
// L3 half h is kc_alpm.u_tmem_lpm.g_l3_half[h].u_bank. Row r lies in sub-bank r & 1 at address r >> 1; a row is 16
// slots of 66-bit SECDED codewords, slot s in bits [s * 66 +: 66], and an empty slot is all zero.

#include <array>
#include <cstdint>

#include "Vkc_alpm.h"
#include "Vkc_alpm___024root.h"
#include "kc_model.h"
#include "tb_util.h"

namespace tb {

class L3Backdoor {
 public:
  static constexpr int kRowBits = 1056;
  static constexpr int kWords = kRowBits / 32;
  static constexpr int kSlots = 16;
  static constexpr int kSlotBits = 66;
  static constexpr int kRows = 6144;
  using Row = std::array<uint32_t, kWords>;

  explicit L3Backdoor(Vkc_alpm* top) : root_(top->rootp) {}

  Row row_word(int half, int row) const {
    const uint32_t* w = words(half, row);
    Row out{};
    for (int i = 0; i < kWords; ++i) out[i] = w[i];
    return out;
  }

  bool row_empty(int half, int row) const {
    const uint32_t* w = words(half, row);
    for (int i = 0; i < kWords; ++i)
      if (w[i]) return false;
    return true;
  }

  bool slot_empty(int half, int row, int slot) const {
    for (int b = slot * kSlotBits; b < (slot + 1) * kSlotBits; ++b)
      if (bit(half, row, b)) return false;
    return true;
  }

  // lowest slot whose codeword is not zero, -1 for an empty row
  int first_used_slot(int half, int row) const {
    for (int s = 0; s < kSlots; ++s)
      if (!slot_empty(half, row, s)) return s;
    return -1;
  }

  // two bits of one slot's codeword inverted; the same call puts them back
  void l3_flip(int half, int row, int slot, int bit_a, int bit_b) {
    if (slot < 0 || slot >= kSlots || bit_a < 0 || bit_a >= kSlotBits || bit_b < 0 || bit_b >= kSlotBits ||
        bit_a == bit_b)
      throw TestFail(format("backdoor flip of slot %d bits %d and %d is out of range", slot, bit_a, bit_b));
    uint32_t* w = words(half, row);
    for (int b : {slot * kSlotBits + bit_a, slot * kSlotBits + bit_b}) w[b / 32] ^= 1u << (b % 32);
  }

 private:
  bool bit(int half, int row, int b) const { return words(half, row)[b / 32] >> (b % 32) & 1; }

  uint32_t* words(int half, int row) const {
    if (half < 0 || half > 1 || row < 0 || row >= kRows)
      throw TestFail(format("backdoor access to L3 half %d row %d is out of range", half, row));
    const int address = row >> 1;
    switch (half * 2 + (row & 1)) {
      case 0:
        return root_->kc_alpm__DOT__u_tmem_lpm__DOT__g_l3_half__BRA__0__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem[address].data();
      case 1:
        return root_->kc_alpm__DOT__u_tmem_lpm__DOT__g_l3_half__BRA__0__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem[address].data();
      case 2:
        return root_->kc_alpm__DOT__u_tmem_lpm__DOT__g_l3_half__BRA__1__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem[address].data();
      default:
        return root_->kc_alpm__DOT__u_tmem_lpm__DOT__g_l3_half__BRA__1__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem[address].data();
    }
  }

  Vkc_alpm___024root* root_;
};

// read-only backdoor into the EM table memory, for watching the slots that a command writes. EM bank b is
// kc_alpm.u_tmem.g_em_bank[b].u_bank, with its rows split over two sub-banks as in L3; a row is four 111-bit SECDED
// codewords, slot s in bits [s * 111 +: 111]. No EM word is changed here, because the bank checkers keep a shadow
// of every EM row and flag a word that changed without a write.
class EmBackdoor {
 public:
  static constexpr int kSlots = 4;
  static constexpr int kSlotBits = 111;
  static constexpr int kSlotWords = 4;
  using Word = std::array<uint32_t, kSlotWords>;

  explicit EmBackdoor(Vkc_alpm* top) : root_(top->rootp) {
    memories_ = {
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__0__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__0__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__1__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__1__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__2__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__2__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__3__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__3__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__4__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__4__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__5__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__5__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__6__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__6__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__7__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem,
        &root_->kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__7__KET____DOT__u_bank__DOT__g_sub__BRA__1__KET____DOT__u_sram__DOT__mem,
    };
  }

  Word slot_word(int bank, int row, int slot) const {
    check(bank, row, slot);
    Word out{};
    for (int b = 0; b < kSlotBits; ++b)
      if (bit(bank, row, slot * kSlotBits + b)) out[b / 32] |= 1u << (b % 32);
    return out;
  }

  bool slot_empty(int bank, int row, int slot) const {
    const Word w = slot_word(bank, row, slot);
    return !(w[0] | w[1] | w[2] | w[3]);
  }

 private:
  static void check(int bank, int row, int slot) {
    if (bank < 0 || bank >= kc::kBanks || row < 0 || row >= kc::kRows || slot < 0 || slot >= kSlots)
      throw TestFail(format("backdoor access to EM bank %d row %d slot %d is out of range", bank, row, slot));
  }

  bool bit(int bank, int row, int b) const { return words(bank, row)[b / 32] >> (b % 32) & 1; }

  const uint32_t* words(int bank, int row) const { return (*memories_[bank * 2 + (row & 1)])[row >> 1].data(); }

  using Memory = decltype(Vkc_alpm___024root::kc_alpm__DOT__u_tmem__DOT__g_em_bank__BRA__0__KET____DOT__u_bank__DOT__g_sub__BRA__0__KET____DOT__u_sram__DOT__mem);

  Vkc_alpm___024root* root_;
  // bank b, sub-bank s at 2 * b + s
  std::array<Memory*, 2 * kc::kBanks> memories_{};
};

}  // namespace tb
