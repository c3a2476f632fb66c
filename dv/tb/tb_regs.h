#pragma once

#include <cstdint>

#include "kc_alpm_regs.h"

namespace tb {
namespace reg {

constexpr uint16_t kId = KC_REG_ID;
constexpr uint16_t kVersion = KC_REG_VERSION;
constexpr uint16_t kStatus = KC_REG_STATUS;
constexpr uint16_t kEpoch = KC_REG_EPOCH;
constexpr uint16_t kIrqStatus = KC_REG_IRQ_STATUS;
constexpr uint16_t kIrqMask = KC_REG_IRQ_MASK;
constexpr uint16_t kEmCount = KC_REG_EM_COUNT;
constexpr uint16_t kRehashStatus = KC_REG_REHASH_STATUS;
constexpr uint16_t kEmSeedA = KC_REG_EM_SEED_A;
constexpr uint16_t kEmSeedB = KC_REG_EM_SEED_B;
constexpr uint16_t kCuckooBound = KC_REG_CUCKOO_BOUND;
constexpr uint16_t kErrLogInfo = KC_REG_ERR_LOG_INFO;
constexpr uint16_t kErrLogRow = KC_REG_ERR_LOG_ROW;
constexpr uint16_t kErrLogClear = KC_REG_ERR_LOG_CLEAR;
constexpr uint16_t kErrInjCtrl = KC_REG_ERR_INJ_CTRL;
constexpr uint16_t kErrInjBits = KC_REG_ERR_INJ_BITS;
constexpr uint16_t kWinCtrl = KC_REG_WIN_CTRL;
constexpr uint16_t kCntSnapshot = KC_REG_CNT_SNAPSHOT;

constexpr uint16_t win_data(int word) { return static_cast<uint16_t>(KC_REG_WIN_DATA(word)); }
constexpr uint16_t range_bounds(int n) { return static_cast<uint16_t>(KC_REG_RANGE_BOUNDS(n)); }
constexpr uint16_t range_sel(int n) { return static_cast<uint16_t>(KC_REG_RANGE_SEL(n)); }
constexpr uint16_t cnt_lo(int k) { return static_cast<uint16_t>(KC_REG_CNT_LO(k)); }
constexpr uint16_t cnt_hi(int k) { return static_cast<uint16_t>(KC_REG_CNT_HI(k)); }

constexpr uint32_t kIdValue = KC_ID_VALUE;
constexpr uint32_t kVersionValue = KC_VERSION_VALUE;
constexpr uint32_t kSeedAReset = KC_EM_SEED_A_RESET;
constexpr uint32_t kSeedBReset = KC_EM_SEED_B_RESET;
constexpr uint32_t kCuckooBoundReset = KC_CUCKOO_BOUND_RESET;

// status bits
constexpr uint32_t kStatusInitDone = KC_STATUS_INIT_DONE_MASK;
constexpr uint32_t kStatusBusy = KC_STATUS_BUSY_MASK;
constexpr uint32_t kStatusTxnOpen = KC_STATUS_TXN_OPEN_MASK;
constexpr uint32_t kStatusRehash = KC_STATUS_REHASH_MASK;
constexpr uint32_t kStatusCmdEmpty = KC_STATUS_CMD_EMPTY_MASK;
constexpr uint32_t kRehashCursor = KC_REHASH_CURSOR_MASK;
constexpr uint32_t kRehashWayB = KC_REHASH_WAY_MASK;
constexpr uint32_t kRehashPaused = KC_REHASH_PAUSED_MASK;
constexpr uint32_t kStatusRcptFull = KC_STATUS_RCPT_FULL_MASK;

// irq bits
constexpr uint32_t kIrqCorrected = KC_IRQ_ECC_CORR_MASK;
constexpr uint32_t kIrqUncorrectable = KC_IRQ_ECC_UNCORR_MASK;
constexpr uint32_t kIrqBadCommand = KC_IRQ_BAD_COMMAND_MASK;
constexpr uint32_t kIrqInitDone = KC_IRQ_INIT_DONE_MASK;
constexpr uint32_t kIrqHitDrop = KC_IRQ_HIT_DROP_MASK;
constexpr uint32_t kIrqAll = KC_IRQ_ALL_MASK;

// error log and injection fields
constexpr uint32_t kLogValid = KC_ERR_LOG_VALID_MASK;
constexpr uint32_t kLogUncorrectable = KC_ERR_LOG_UNCORR_MASK;
constexpr uint32_t log_table(uint32_t info) { return (info & KC_ERR_LOG_TABLE_MASK) >> KC_ERR_LOG_TABLE_SHIFT; }
constexpr uint32_t log_bank(uint32_t info) { return (info & KC_ERR_LOG_BANK_MASK) >> KC_ERR_LOG_BANK_SHIFT; }
constexpr uint32_t log_slot(uint32_t info) { return (info & KC_ERR_LOG_SLOT_MASK) >> KC_ERR_LOG_SLOT_SHIFT; }
constexpr uint32_t inj_ctrl(bool arm, int table, int slot, bool double_bit) {
  return (arm ? KC_ERR_INJ_ARM_MASK : 0u) |
         ((static_cast<uint32_t>(table) << KC_ERR_INJ_TABLE_SHIFT) & KC_ERR_INJ_TABLE_MASK) |
         ((static_cast<uint32_t>(slot) << KC_ERR_INJ_SLOT_SHIFT) & KC_ERR_INJ_SLOT_MASK) |
         (double_bit ? KC_ERR_INJ_DOUBLE_MASK : 0u);
}
constexpr uint32_t kInjCtrlFields =
    KC_ERR_INJ_ARM_MASK | KC_ERR_INJ_TABLE_MASK | KC_ERR_INJ_SLOT_MASK | KC_ERR_INJ_DOUBLE_MASK;
constexpr uint32_t inj_bits(int bit_a, int bit_b) {
  return ((static_cast<uint32_t>(bit_a) << KC_ERR_INJ_BIT_A_SHIFT) & KC_ERR_INJ_BIT_A_MASK) |
         ((static_cast<uint32_t>(bit_b) << KC_ERR_INJ_BIT_B_SHIFT) & KC_ERR_INJ_BIT_B_MASK);
}

// window operations
constexpr uint32_t kWinOpProfile = KC_WIN_OP_PROFILE;
constexpr uint32_t kWinOpRange = KC_WIN_OP_RANGE;
constexpr uint32_t win_ctrl(uint32_t op, int index) {
  return ((op << KC_WIN_CTRL_OP_SHIFT) & KC_WIN_CTRL_OP_MASK) | (static_cast<uint32_t>(index) & KC_WIN_CTRL_INDEX_MASK);
}

// axi responses
constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlvErr = 2;

}  // namespace reg

namespace cnt {

constexpr int kLookups = KC_CNT_LOOKUPS;
constexpr int kEmHits = KC_CNT_EM_HITS;
constexpr int kStashHits = KC_CNT_STASH_HITS;
constexpr int kLpmHits = KC_CNT_LPM_HITS;
constexpr int kAclHits = KC_CNT_ACL_HITS;
constexpr int kEccCorrected = KC_CNT_ECC_CORRECTED;
constexpr int kEccUncorrectable = KC_CNT_ECC_UNCORRECTABLE;
constexpr int kCommands = KC_CNT_COMMANDS;
constexpr int kReceipts = KC_CNT_RECEIPTS(0);
constexpr int kCommits = KC_CNT_COMMITS;
constexpr int kAborts = KC_CNT_ABORTS;
constexpr int kAged = KC_CNT_AGED;
constexpr int kMntStalls = KC_CNT_MNT_STALLS;
constexpr int kHitDrops = KC_CNT_HIT_DROPS;
constexpr int kCount = KC_CNT_N;

}  // namespace cnt

namespace rc {

constexpr uint8_t kOk = KC_RC_OK;
constexpr uint8_t kTableFull = KC_RC_TABLE_FULL;
constexpr uint8_t kChainTooLong = KC_RC_CHAIN_TOO_LONG;
constexpr uint8_t kUnsupportedMask = KC_RC_UNSUPPORTED_MASK;
constexpr uint8_t kNotFound = KC_RC_NOT_FOUND;
constexpr uint8_t kUncorrectable = KC_RC_UNCORRECTABLE;
constexpr uint8_t kAborted = KC_RC_ABORTED;
constexpr uint8_t kTxnTooLarge = KC_RC_TXN_TOO_LARGE;
constexpr uint8_t kBadCommand = KC_RC_BAD_COMMAND;
constexpr int kCodes = KC_RC_N;

}  // namespace rc

inline const char* code_name(uint8_t code) {
  static const char* const names[rc::kCodes] = {"OK",            "TABLE_FULL", "CHAIN_TOO_LONG",
                                                "UNSUPPORTED_MASK", "NOT_FOUND",  "UNCORRECTABLE",
                                                "ABORTED",       "TXN_TOO_LARGE", "BAD_COMMAND"};
  return code < rc::kCodes ? names[code] : "unknown";
}

namespace op {

constexpr uint8_t kBegin = KC_OP_BEGIN;
constexpr uint8_t kCommit = KC_OP_COMMIT;
constexpr uint8_t kAbort = KC_OP_ABORT;
constexpr uint8_t kEmInsert = KC_OP_EM_INSERT;
constexpr uint8_t kEmDelete = KC_OP_EM_DELETE;
constexpr uint8_t kLpmInsert = KC_OP_LPM_INSERT;
constexpr uint8_t kLpmDelete = KC_OP_LPM_DELETE;
constexpr uint8_t kAclInsert = KC_OP_ACL_INSERT;
constexpr uint8_t kAclDelete = KC_OP_ACL_DELETE;
constexpr uint8_t kAclGroup = KC_OP_ACL_GROUP;
constexpr uint8_t kRehash = KC_OP_REHASH;
constexpr uint8_t kSetSplit = KC_OP_SET_SPLIT;
constexpr uint8_t kAudit = KC_OP_AUDIT;

}  // namespace op

// timing from the interface
constexpr int kLatency = 22;
constexpr int kInitSweepCycles = 3072;
constexpr int kRcptQueueBeats = KC_RCPT_QUEUE_BEATS;
constexpr int kCmdQueueBeats = KC_CMD_QUEUE_BEATS;

}  // namespace tb
