#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "kc_model.h"
#include "tb_scoreboard.h"
#include "tb_util.h"

namespace tb {
namespace maint {

constexpr uint8_t kOpAudit = 0x42;
constexpr uint8_t kOpAged = 0x50;

enum Table : int { kTableEm = 0, kTableL2 = 1, kTableL3 = 2, kTableVrf = 3, kTableAcl = 4 };
constexpr std::array<int, 5> kTableRows = {1024, 320, 6144, 4096, 64};
constexpr std::array<const char*, 5> kTableNames = {"EM", "L2", "L3", "VRF", "ACL"};

inline std::vector<uint64_t> cmd_audit(int table, int first, int last, bool check_only, uint16_t cookie) {
  const uint64_t head = uint64_t(kOpAudit) << 56 | uint64_t(check_only) << 48 | uint64_t(cookie) << 32 |
                        uint32_t(table & 0xF);
  return {head, uint64_t(first & 0x1FFF) | uint64_t(last & 0x1FFF) << 16};
}

// zlib crc32
inline uint32_t crc32(const std::vector<uint8_t>& data) {
  static const auto table = [] {
    std::array<uint32_t, 256> t{};
    for (uint32_t i = 0; i < 256; ++i) {
      uint32_t c = i;
      for (int k = 0; k < 8; ++k) c = c & 1 ? c >> 1 ^ 0xEDB88320u : c >> 1;
      t[i] = c;
    }
    return t;
  }();
  uint32_t c = 0xFFFFFFFFu;
  for (uint8_t b : data) c = table[(c ^ b) & 0xFF] ^ c >> 8;
  return c ^ 0xFFFFFFFFu;
}

// fields concatenated most significant first, written most significant byte first
class DigestInput {
 public:
  void add(uint64_t value, int width) {
    for (int i = width - 1; i >= 0; --i) bits_.push_back(value >> i & 1);
  }
  void add_bits(const kc::Bits& value, int width) {
    for (int i = width - 1; i >= 0; --i) bits_.push_back(value[i / 64] >> (i % 64) & 1);
  }
  uint32_t crc(int bytes) const {
    std::vector<uint8_t> out(bytes, 0);
    const int pad = bytes * 8 - static_cast<int>(bits_.size());
    for (size_t i = 0; i < bits_.size(); ++i) {
      const int bit = pad + static_cast<int>(i);
      if (bits_[i]) out[bit / 8] |= static_cast<uint8_t>(0x80 >> (bit % 8));
    }
    return crc32(out);
  }
  size_t width() const { return bits_.size(); }

 private:
  std::vector<uint8_t> bits_;
};

// key bytes as a number, the first byte most significant
inline uint64_t key_part(const std::array<uint8_t, 18>& key, int first, int count) {
  uint64_t v = 0;
  for (int i = first; i < first + count && i < first + 8; ++i) v = v << 8 | key[i];
  return v;
}

// the 72 key bits of one em slot: key[143:72] in the even slot of a 144-bit pair and key[71:0] in the odd one
inline uint32_t em_digest(bool wide, bool upper, bool is_static, uint32_t result, const std::array<uint8_t, 18>& key) {
  const int first = wide && upper ? 9 : 0;
  DigestInput d;
  d.add(wide, 1);
  d.add(upper, 1);
  d.add(is_static, 1);
  d.add(result & 0xFFFFFF, 24);
  d.add(key[first], 8);
  d.add(key_part(key, first + 1, 8), 64);
  return d.crc(13);
}

inline uint32_t l3_digest(int length, uint32_t address, uint16_t nexthop) {
  DigestInput d;
  d.add(length & 0x7F, 7);
  d.add(address, 32);
  d.add(nexthop, 16);
  return d.crc(7);
}

// an L2 pivot: key is {vrf, address} masked to len bits (12 plus the prefix length), an IPv4 address in key bits 63:32
inline uint32_t l2_digest(int len, uint16_t vrf, uint64_t address, bool ipv6, bool bkt_valid, int bkt, bool def_valid,
                          uint16_t def_nexthop) {
  const uint64_t key_address = ipv6 ? address : address << 32;
  const int vrf_bits = std::min(len, 12), address_bits = std::max(0, std::min(len - 12, 64));
  const uint16_t vrf_part =
      vrf_bits == 0 ? 0 : static_cast<uint16_t>((vrf & 0xFFF) >> (12 - vrf_bits) << (12 - vrf_bits));
  const uint64_t address_part = address_bits == 0 ? 0 : key_address >> (64 - address_bits) << (64 - address_bits);
  DigestInput d;
  d.add(len & 0x7F, 7);
  d.add(vrf_part, 12);
  d.add(address_part, 64);
  d.add(bkt_valid, 1);
  d.add(bkt_valid ? bkt & 0x3FFF : 0, 14);
  d.add(def_valid, 1);
  d.add(def_valid ? def_nexthop : 0, 16);
  return d.crc(15);
}

inline uint32_t vrf_digest(uint16_t nexthop) {
  DigestInput d;
  d.add(nexthop, 16);
  return d.crc(2);
}

inline uint32_t acl_digest(const kc::Model::AuditRule& rule) {
  DigestInput d;
  d.add(rule.wide, 1);
  d.add(rule.priority, 16);
  d.add(rule.rule_id, 16);
  d.add(rule.action & 0xFFFFFF, 24);
  d.add_bits(rule.value, 320);
  return d.crc(48);
}

struct AuditResult {
  uint32_t crc_sum = 0;
  uint64_t live = 0, corrected = 0, uncorrectable = 0;
  // the l2 digest is not predicted, only its live count
  bool crc_known = true;
  uint64_t beat() const {
    return uint64_t(crc_sum) << 32 | std::min<uint64_t>(live, 0xFFFF) << 16 | std::min<uint64_t>(corrected, 0xFF) << 8 |
           std::min<uint64_t>(uncorrectable, 0xFF);
  }
};

inline std::string describe(const AuditResult& r) {
  return format("crc_sum 0x%08x live %llu corrected %llu uncorrectable %llu", r.crc_sum, (unsigned long long)r.live,
                (unsigned long long)r.corrected, (unsigned long long)r.uncorrectable);
}

inline AuditResult unpack_result(uint64_t beat) {
  AuditResult r;
  r.crc_sum = static_cast<uint32_t>(beat >> 32);
  r.live = beat >> 16 & 0xFFFF;
  r.corrected = beat >> 8 & 0xFF;
  r.uncorrectable = beat & 0xFF;
  return r;
}

// the receipt header of an audit answered OK, for a test that answers audits itself and checks the result beat
inline kc::Receipt audit_header(const kc::Model& model, const std::vector<uint64_t>& beats) {
  kc::Receipt want;
  want.opcode = kOpAudit;
  want.cookie = static_cast<uint16_t>(beats[0] >> 32);
  want.code = kc::kOk;
  want.epoch = model.epoch();
  return want;
}

// the result beat of an audit answered OK
inline AuditResult audit_result(const Scoreboard& sb, const CommandPtr& command) {
  const auto& receipts = sb.receipts();
  for (size_t i = 0; i < receipts.size(); ++i) {
    if (receipts[i].command != command) continue;
    for (const auto& tail : sb.receipt_tails())
      if (tail.first == i) return unpack_result(tail.second.at(0));
  }
  throw TestFail("no result beat for an AUDIT answered OK");
}

// em slots of rows first..last in every bank; a scrub is applied to the model as the block applies it, and its
// first row write, in row order with the banks of a row in order, takes an armed injection
inline AuditResult audit_em(kc::Model& model, int first, int last, bool scrub) {
  AuditResult r;
  std::vector<int> clear, clean, written;
  for (int row = first; row <= last; ++row) {
    for (int bank = 0; bank < kc::kBanks; ++bank) {
      bool rewrite = false;
      for (int s = 0; s < kc::kSlots; ++s) {
        const int index = (bank * kc::kRows + row) * kc::kSlots + s;
        const auto x = model.audit_em_slot(index);
        const bool wide = x.kind == 2 || x.kind == 3;
        if (x.err == 1) {
          ++r.corrected;
          clean.push_back(index);
          rewrite = true;
        }
        if (x.err == 2) {
          ++r.uncorrectable;
          clear.push_back(index);
          if (wide) clear.push_back(index ^ 1);
          rewrite = true;
          continue;
        }
        if (x.kind == 0) continue;
        if (wide && model.audit_em_slot(index ^ 1).err == 2) continue;
        ++r.live;
        r.crc_sum += em_digest(wide, x.kind == 3, x.is_static, x.result, x.key);
      }
      if (rewrite) written.push_back(bank * kc::kRows + row);
    }
  }
  if (!scrub) return r;
  for (int index : clean) model.audit_scrub_em_slot(index, false);
  for (int index : clear) model.audit_scrub_em_slot(index, true);
  int slot = 0, bit_a = 0, bit_b = 0;
  bool double_bit = false;
  if (!written.empty() && model.audit_injection(slot, double_bit, bit_a, bit_b)) {
    auto in_word = [](int bit) { return bit >= 0 && bit < kc::kCodewordBits; };
    int flips = in_word(bit_a);
    if (double_bit && in_word(bit_b)) flips += bit_a == bit_b && in_word(bit_a) ? -1 : 1;
    const int base = written.front() * kc::kSlots;
    if (slot < kc::kSlots)
      model.audit_take_injection(base + slot, flips == 0 ? 0 : flips == 1 ? 1 : 2);
    else
      model.audit_take_injection(base, model.audit_em_slot(base).err);
  }
  return r;
}

inline AuditResult audit_lpm(const kc::Model& model, int table, int first, int last) {
  AuditResult r;
  std::set<std::pair<bool, uint16_t>> pivots;
  for (const kc::Route& route : model.audit_routes()) {
    if (route.length == 0) {
      if (table == kTableVrf && route.vrf >= first && route.vrf <= last) {
        ++r.live;
        r.crc_sum += vrf_digest(route.nexthop);
      }
      continue;
    }
    pivots.insert({route.ipv6, route.vrf});
    if (table != kTableL3) continue;
    if (route.ipv6) {
      r.live += 2;
      r.crc_sum += l3_digest(route.length, static_cast<uint32_t>(route.address >> 32), route.nexthop);
      r.crc_sum += l3_digest(route.length, static_cast<uint32_t>(route.address), route.nexthop);
    } else {
      r.live += 1;
      r.crc_sum += l3_digest(route.length, static_cast<uint32_t>(route.address), route.nexthop);
    }
  }
  if (table == kTableL2) {
    r.live = pivots.size();
    r.crc_known = false;
  }
  return r;
}

inline AuditResult audit_acl(const kc::Model& model, int first, int last) {
  AuditResult r;
  for (const auto& rule : model.audit_acl_rules()) {
    if (rule.place >= kc::kAclBanks * 256) continue;
    const int row = rule.place % 256 / 4;
    if (row < first || row > last) continue;
    ++r.live;
    r.crc_sum += acl_digest(rule);
  }
  return r;
}

// the audit as the specification gives it, or nothing for a command it does not answer itself
struct AuditModel {
  explicit AuditModel(kc::Model& table_model) : model(table_model) {}
  kc::Model& model;
  bool partial_lpm = false;
  uint64_t audits = 0;
  AuditResult last_result;
  int last_table = -1;

  bool malformed(const std::vector<uint64_t>& beats) const {
    if (beats.size() != 2) return true;
    const int table = beats[0] & 0xF;
    const uint64_t range = beats[1];
    if (table > kTableAcl) return true;
    if (range & ~uint64_t(0x1FFF1FFF)) return true;
    const int first = range & 0x1FFF, last = range >> 16 & 0x1FFF;
    return first > last || last >= kTableRows[table];
  }

  bool answer(const std::vector<uint64_t>& beats, kc::Receipt& want, std::vector<TailBeat>& tail) {
    if (beats.empty() || uint8_t(beats[0] >> 56) != kOpAudit || model.txn_open()) return false;
    want = kc::Receipt{};
    want.opcode = kOpAudit;
    want.cookie = static_cast<uint16_t>(beats[0] >> 32);
    want.epoch = model.epoch();
    if (malformed(beats)) {
      want.code = kc::kBadCommand;
      return true;
    }
    const int table = beats[0] & 0xF;
    const int first = beats[1] & 0x1FFF, last = beats[1] >> 16 & 0x1FFF;
    const bool scrub = !(beats[0] >> 48 & 1);
    AuditResult r;
    if (table == kTableEm)
      r = audit_em(model, first, last, scrub);
    else if (table == kTableAcl)
      r = audit_acl(model, first, last);
    else
      r = audit_lpm(model, table, first, last);
    ++audits;
    last_result = r;
    last_table = table;
    want.code = kc::kOk;
    // the l2 pivots depend on where the engine placed its splits, which this model does not follow, so the l2
    // digest and live count are taken from the block and compared between audits (audit_live_counts checks the
    // count against the allocation policy)
    tail = {{r.beat(), r.crc_known ? ~uint64_t(0) : 0xFFFFull}};
    return true;
  }
};

// an aged notice: the key after the header, laid out as in EM_INSERT
inline bool aged_key(const kc::Receipt& head, const std::vector<uint64_t>& beats, kc::EmKey& key) {
  key = kc::EmKey{};
  key.wide = head.info & 1;
  if (beats.size() != (key.wide ? 3u : 2u)) return false;
  const int bytes = key.wide ? 18 : 9;
  int end = bytes;
  for (size_t b = 0; b < beats.size(); ++b, end -= 8) {
    const int first = std::max(0, end - 8);
    uint64_t beat = beats[b];
    if (end - first < 8 && beat >> (8 * (end - first)) != 0) return false;
    for (int i = end - 1; i >= first; --i, beat >>= 8) key.bytes[i] = static_cast<uint8_t>(beat);
  }
  return true;
}

}  // namespace maint
}  // namespace tb
