#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace kc_acl {

constexpr int kBanks = 32;
constexpr int kRows = 64;
constexpr int kSlots = 4;
constexpr int kGroups = 16;
constexpr int kOverflow = 256;
constexpr int kRules = 4096;
constexpr int kWideBytes = 40;
constexpr int kNarrowBytes = 20;
constexpr uint32_t kBankSeedStep = 0x9e3779b9u;

enum class Code { ok = 0, tableFull = 1, unsupportedMask = 3, notFound = 4, badCommand = 8 };
enum class State { empty, valid, pendAdd, pendDel };

// a 320-bit field, byte 0 holds bits 319:312; a 160-bit rule uses bytes 20 to 39
using Bits = std::array<uint8_t, kWideBytes>;

struct Rule {
  bool wide = false;
  uint16_t priority = 0;
  uint16_t id = 0;
  uint32_t action = 0;
  Bits value{};
  Bits mask{};
};

struct Entry {
  State state = State::empty;
  bool wide = false;
  uint16_t priority = 0;
  uint16_t id = 0;
  uint32_t action = 0;
  Bits value{};
  Bits mask{};
};

struct GroupCfg {
  bool valid = false;
  bool wide = false;
  Bits mask{};
};

struct BankCfg {
  bool valid = false;
  int group = 0;
  uint32_t seed = 0;
};

// where a command put or found a rule
struct Place {
  bool overflow = false;
  int bank = 0;
  int row = 0;
  int slot = 0;
  int index = 0;
};

uint32_t crc32c(const Bits& value, bool wide);
uint32_t hashMix(uint32_t x);
uint32_t bankSeed(uint32_t base, int bank);
int bankRow(const Bits& masked, bool wide, uint32_t seed);
Bits masked(const Bits& value, const Bits& mask, bool wide);

// banks per group in proportion to rules, at least one each
std::vector<int> bankCounts(const std::vector<int>& rules);

class Table {
 public:
  Code group(int g, bool wide, uint32_t bankMask, uint32_t baseSeed, const Bits& mask);
  Code insert(const Rule& rule, Place* where = nullptr);
  Code remove(const Rule& rule, Place* where = nullptr);
  void commit();
  void abort();

  int overflowUsed() const;
  int bankRules(int bank) const;
  const Entry& slot(int bank, int row, int s) const { return slots_[bank][row][s]; }
  const Entry& overflow(int index) const { return ovf_[index]; }
  const GroupCfg& groupCfg(int g) const { return groups_[g]; }
  const BankCfg& bankCfg(int b) const { return banks_[b]; }

 private:
  int matchGroup(const Rule& rule) const;
  bool find(const Rule& rule, int g, Place* where) const;
  bool placeNew(const Rule& rule, int g, Place* where) const;
  Entry& at(const Place& p);
  static bool live(State s) { return s == State::valid || s == State::pendAdd; }

  std::array<GroupCfg, kGroups> groups_{};
  std::array<BankCfg, kBanks> banks_{};
  std::array<std::array<std::array<Entry, kSlots>, kRows>, kBanks> slots_{};
  std::array<Entry, kOverflow> ovf_{};
};

}  // namespace kc_acl
