#include "acl_place.h"

#include <cstddef>

namespace kc_acl {

namespace {

constexpr uint32_t kCrcPoly = 0x82f63b78u;
constexpr uint8_t kSbox[16] = {0xc, 0x5, 0x6, 0xb, 0x9, 0x0, 0xa, 0xd, 0x3, 0xe, 0xf, 0x8, 0x4, 0x7, 0x1, 0x2};

uint32_t rotl(uint32_t x, int n) { return (x << n) | (x >> (32 - n)); }

int firstByte(bool wide) { return wide ? 0 : kWideBytes - kNarrowBytes; }

}  // namespace

uint32_t crc32c(const Bits& value, bool wide) {
  uint32_t crc = 0xffffffffu;
  for (int i = firstByte(wide); i < kWideBytes; ++i) {
    crc ^= value[i];
    for (int k = 0; k < 8; ++k) crc = (crc & 1u) ? (crc >> 1) ^ kCrcPoly : crc >> 1;
  }
  return ~crc;
}

uint32_t hashMix(uint32_t x) {
  uint32_t s = 0;
  for (int n = 0; n < 8; ++n) s |= static_cast<uint32_t>(kSbox[(x >> (4 * n)) & 0xf]) << (4 * n);
  return s ^ rotl(s, 7) ^ rotl(s, 19);
}

uint32_t bankSeed(uint32_t base, int bank) { return hashMix(base ^ (static_cast<uint32_t>(bank) * kBankSeedStep)); }

int bankRow(const Bits& value, bool wide, uint32_t seed) {
  return static_cast<int>(hashMix(crc32c(value, wide) ^ seed) & (kRows - 1));
}

Bits masked(const Bits& value, const Bits& mask, bool wide) {
  Bits out{};
  for (int i = firstByte(wide); i < kWideBytes; ++i) out[i] = value[i] & mask[i];
  return out;
}

// start every group at one bank, then hand out the rest one at a time to the group with the
// most rules per bank, the lowest group on a tie
std::vector<int> bankCounts(const std::vector<int>& rules) {
  std::vector<int> banks(rules.size(), 1);
  int left = kBanks - static_cast<int>(rules.size());
  while (left-- > 0) {
    size_t best = 0;
    for (size_t g = 1; g < rules.size(); ++g) {
      if (static_cast<int64_t>(rules[g]) * banks[best] > static_cast<int64_t>(rules[best]) * banks[g]) best = g;
    }
    ++banks[best];
  }
  return banks;
}

Code Table::group(int g, bool wide, uint32_t bankMask, uint32_t baseSeed, const Bits& mask) {
  Bits groupMask = masked(mask, mask, wide);
  for (int b = 0; b < kBanks; ++b) {
    bool mine = banks_[b].valid && banks_[b].group == g;
    bool wanted = (bankMask >> b) & 1u;
    if ((mine || wanted) && bankRules(b) != 0) return Code::badCommand;
    if (wanted && banks_[b].valid && banks_[b].group != g) return Code::badCommand;
  }
  if (bankMask != 0) {
    for (int h = 0; h < kGroups; ++h) {
      if (h != g && groups_[h].valid && groups_[h].wide == wide && groups_[h].mask == groupMask) {
        return Code::badCommand;
      }
    }
  }
  for (int b = 0; b < kBanks; ++b) {
    if (banks_[b].valid && banks_[b].group == g) banks_[b] = BankCfg{};
    if ((bankMask >> b) & 1u) banks_[b] = BankCfg{true, g, bankSeed(baseSeed, b)};
  }
  groups_[g] = bankMask != 0 ? GroupCfg{true, wide, groupMask} : GroupCfg{};
  return Code::ok;
}

int Table::matchGroup(const Rule& rule) const {
  for (int g = 0; g < kGroups; ++g) {
    if (groups_[g].valid && groups_[g].wide == rule.wide && groups_[g].mask == rule.mask) return g;
  }
  return -1;
}

bool Table::find(const Rule& rule, int g, Place* where) const {
  if (g >= 0) {
    for (int b = 0; b < kBanks; ++b) {
      if (!banks_[b].valid || banks_[b].group != g) continue;
      int row = bankRow(rule.value, rule.wide, banks_[b].seed);
      for (int s = 0; s < kSlots; ++s) {
        const Entry& e = slots_[b][row][s];
        if (live(e.state) && e.wide == rule.wide && e.id == rule.id && e.value == rule.value) {
          *where = Place{false, b, row, s, 0};
          return true;
        }
      }
    }
  }
  for (int i = 0; i < kOverflow; ++i) {
    const Entry& e = ovf_[i];
    if (live(e.state) && e.wide == rule.wide && e.id == rule.id && e.value == rule.value && e.mask == rule.mask) {
      *where = Place{true, 0, 0, 0, i};
      return true;
    }
  }
  return false;
}

// least loaded candidate row, lowest bank on a tie, lowest free slot; else lowest free overflow entry
bool Table::placeNew(const Rule& rule, int g, Place* where) const {
  int bestFree = 0;
  if (g >= 0) {
    for (int b = 0; b < kBanks; ++b) {
      if (!banks_[b].valid || banks_[b].group != g) continue;
      int row = bankRow(rule.value, rule.wide, banks_[b].seed);
      int free = 0;
      int first = -1;
      for (int s = kSlots - 1; s >= 0; --s) {
        if (slots_[b][row][s].state == State::empty) {
          ++free;
          first = s;
        }
      }
      if (free > bestFree) {
        bestFree = free;
        *where = Place{false, b, row, first, 0};
      }
    }
  }
  if (bestFree > 0) return true;
  for (int i = 0; i < kOverflow; ++i) {
    if (ovf_[i].state == State::empty) {
      *where = Place{true, 0, 0, 0, i};
      return true;
    }
  }
  return false;
}

Code Table::insert(const Rule& command, Place* where) {
  Rule rule = command;
  rule.value = masked(command.value, command.mask, command.wide);
  rule.mask = masked(command.mask, command.mask, command.wide);
  int g = matchGroup(rule);
  Place old;
  bool found = find(rule, g, &old);
  if (found) {
    Entry& e = at(old);
    if (where) *where = old;
    if (e.state == State::pendAdd) {
      e.priority = rule.priority;
      e.action = rule.action;
      return Code::ok;
    }
    if (e.priority == rule.priority && e.action == rule.action) return Code::ok;
  }
  Place place;
  if (!placeNew(rule, g, &place)) return g >= 0 ? Code::tableFull : Code::unsupportedMask;
  Entry& e = at(place);
  e = Entry{State::pendAdd, rule.wide, rule.priority, rule.id, rule.action, rule.value, rule.mask};
  if (place.overflow == false) e.mask = Bits{};
  if (found) at(old).state = State::pendDel;
  if (where) *where = place;
  return Code::ok;
}

Code Table::remove(const Rule& command, Place* where) {
  Rule rule = command;
  rule.value = masked(command.value, command.mask, command.wide);
  rule.mask = masked(command.mask, command.mask, command.wide);
  Place old;
  if (!find(rule, matchGroup(rule), &old)) return Code::notFound;
  Entry& e = at(old);
  if (e.state == State::pendAdd) {
    e = Entry{};
  } else {
    e.state = State::pendDel;
  }
  if (where) *where = old;
  return Code::ok;
}

Entry& Table::at(const Place& p) { return p.overflow ? ovf_[p.index] : slots_[p.bank][p.row][p.slot]; }

int Table::overflowUsed() const {
  int used = 0;
  for (const Entry& e : ovf_) used += e.state != State::empty;
  return used;
}

int Table::bankRules(int bank) const {
  int used = 0;
  for (const auto& row : slots_[bank]) {
    for (const Entry& e : row) used += e.state != State::empty;
  }
  return used;
}

void Table::commit() {
  auto settle = [](Entry& e) {
    if (e.state == State::pendAdd) e.state = State::valid;
    if (e.state == State::pendDel) e = Entry{};
  };
  for (auto& bank : slots_) {
    for (auto& row : bank) {
      for (Entry& e : row) settle(e);
    }
  }
  for (Entry& e : ovf_) settle(e);
}

void Table::abort() {
  auto undo = [](Entry& e) {
    if (e.state == State::pendDel) e.state = State::valid;
    if (e.state == State::pendAdd) e = Entry{};
  };
  for (auto& bank : slots_) {
    for (auto& row : bank) {
      for (Entry& e : row) undo(e);
    }
  }
  for (Entry& e : ovf_) undo(e);
}

}  // namespace kc_acl
