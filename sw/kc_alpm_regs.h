#ifndef KC_ALPM_REGS_H
#define KC_ALPM_REGS_H

/* register addresses */
#define KC_REG_ID                 0x0000u
#define KC_REG_VERSION            0x0004u
#define KC_REG_STATUS             0x0008u
#define KC_REG_EPOCH              0x000Cu
#define KC_REG_IRQ_STATUS         0x0010u
#define KC_REG_IRQ_MASK           0x0014u
#define KC_REG_EM_COUNT           0x0018u
#define KC_REG_REHASH_STATUS      0x001Cu
#define KC_REG_EM_SEED_A          0x0020u
#define KC_REG_EM_SEED_B          0x0024u
#define KC_REG_CUCKOO_BOUND       0x0028u
#define KC_REG_ERR_LOG_INFO       0x0030u
#define KC_REG_ERR_LOG_ROW        0x0034u
#define KC_REG_ERR_LOG_CLEAR      0x0038u
#define KC_REG_ERR_INJ_CTRL       0x0040u
#define KC_REG_ERR_INJ_BITS       0x0044u
#define KC_REG_WIN_CTRL           0x0050u
#define KC_REG_AGING_CTRL         0x0058u
#define KC_REG_AGING_INTERVAL     0x005Cu
#define KC_REG_AGING_STATUS       0x0060u
#define KC_REG_HIT_WIN_ADDR       0x0064u
#define KC_REG_HIT_WIN_DATA       0x0068u
#define KC_REG_LPM_SPLIT          0x006Cu
#define KC_REG_ACL_HIT_WIN_ADDR   0x0070u
#define KC_REG_ACL_HIT_WIN_DATA   0x0074u
#define KC_REG_WIN_DATA(w)        (0x0080u + 4u * (unsigned)(w))
#define KC_REG_RANGE_BOUNDS(n)    (0x0100u + 8u * (unsigned)(n))
#define KC_REG_RANGE_SEL(n)       (0x0104u + 8u * (unsigned)(n))
#define KC_REG_CNT_SNAPSHOT       0x0200u
#define KC_REG_CNT_LO(k)          (0x0300u + 8u * (unsigned)(k))
#define KC_REG_CNT_HI(k)          (0x0304u + 8u * (unsigned)(k))

/* identification */
#define KC_ID_VALUE               0x4B434150u
#define KC_VERSION_VALUE          0x00010000u

/* STATUS */
#define KC_STATUS_INIT_DONE_SHIFT 0
#define KC_STATUS_INIT_DONE_MASK  0x00000001u
#define KC_STATUS_BUSY_SHIFT      1
#define KC_STATUS_BUSY_MASK       0x00000002u
#define KC_STATUS_TXN_OPEN_SHIFT  2
#define KC_STATUS_TXN_OPEN_MASK   0x00000004u
#define KC_STATUS_REHASH_SHIFT    3
#define KC_STATUS_REHASH_MASK     0x00000008u
#define KC_STATUS_CMD_EMPTY_SHIFT 4
#define KC_STATUS_CMD_EMPTY_MASK  0x00000010u
#define KC_STATUS_RCPT_FULL_SHIFT 5
#define KC_STATUS_RCPT_FULL_MASK  0x00000020u

/* REHASH_STATUS */
#define KC_REHASH_CURSOR_SHIFT    0
#define KC_REHASH_CURSOR_MASK     0x000003FFu
#define KC_REHASH_WAY_SHIFT       16
#define KC_REHASH_WAY_MASK        0x00010000u
#define KC_REHASH_PAUSED_SHIFT    17
#define KC_REHASH_PAUSED_MASK     0x00020000u
#define KC_REHASH_ROWS            1024u

/* EPOCH and EM_COUNT */
#define KC_EPOCH_MASK             0x0000FFFFu
#define KC_EM_COUNT_MASK          0x0000FFFFu

/* IRQ_STATUS and IRQ_MASK */
#define KC_IRQ_ECC_CORR_SHIFT     0
#define KC_IRQ_ECC_CORR_MASK      0x00000001u
#define KC_IRQ_ECC_UNCORR_SHIFT   1
#define KC_IRQ_ECC_UNCORR_MASK    0x00000002u
#define KC_IRQ_BAD_COMMAND_SHIFT  2
#define KC_IRQ_BAD_COMMAND_MASK   0x00000004u
#define KC_IRQ_INIT_DONE_SHIFT    3
#define KC_IRQ_INIT_DONE_MASK     0x00000008u
#define KC_IRQ_HIT_DROP_SHIFT     4
#define KC_IRQ_HIT_DROP_MASK      0x00000010u
#define KC_IRQ_ALL_MASK           0x0000001Fu

/* seeds */
#define KC_EM_SEED_A_RESET        0x9E3779B9u
#define KC_EM_SEED_B_RESET        0x7F4A7C15u

/* CUCKOO_BOUND */
#define KC_CUCKOO_BOUND_MASK      0x0000007Fu
#define KC_CUCKOO_BOUND_RESET     64u
#define KC_CUCKOO_BOUND_MAX       64u

/* ERR_LOG_INFO, ERR_LOG_ROW, ERR_LOG_CLEAR */
#define KC_ERR_LOG_VALID_SHIFT    31
#define KC_ERR_LOG_VALID_MASK     0x80000000u
#define KC_ERR_LOG_UNCORR_SHIFT   30
#define KC_ERR_LOG_UNCORR_MASK    0x40000000u
#define KC_ERR_LOG_TABLE_SHIFT    24
#define KC_ERR_LOG_TABLE_MASK     0x0F000000u
#define KC_ERR_LOG_BANK_SHIFT     16
#define KC_ERR_LOG_BANK_MASK      0x001F0000u
#define KC_ERR_LOG_SLOT_SHIFT     0
#define KC_ERR_LOG_SLOT_MASK      0x0000000Fu
#define KC_ERR_LOG_ROW_SHIFT      0
#define KC_ERR_LOG_ROW_MASK       0x00001FFFu
#define KC_ERR_LOG_CLEAR_MASK     0x00000001u

/* ERR_INJ_CTRL and ERR_INJ_BITS */
#define KC_ERR_INJ_ARM_SHIFT      0
#define KC_ERR_INJ_ARM_MASK       0x00000001u
#define KC_ERR_INJ_TABLE_SHIFT    4
#define KC_ERR_INJ_TABLE_MASK     0x000000F0u
#define KC_ERR_INJ_SLOT_SHIFT     8
#define KC_ERR_INJ_SLOT_MASK      0x00000F00u
#define KC_ERR_INJ_DOUBLE_SHIFT   12
#define KC_ERR_INJ_DOUBLE_MASK    0x00001000u
#define KC_ERR_INJ_BIT_A_SHIFT    0
#define KC_ERR_INJ_BIT_A_MASK     0x000003FFu
#define KC_ERR_INJ_BIT_B_SHIFT    16
#define KC_ERR_INJ_BIT_B_MASK     0x03FF0000u
#define KC_EM_SLOT_CODEWORD_BITS  111u

/* AGING_CTRL, AGING_INTERVAL and AGING_STATUS */
#define KC_AGING_ENABLE_SHIFT     0
#define KC_AGING_ENABLE_MASK      0x00000001u
#define KC_AGING_LIMIT_SHIFT      4
#define KC_AGING_LIMIT_MASK       0x00000030u
#define KC_AGING_LIMIT_RESET      3u
#define KC_AGING_INTERVAL_RESET   0x00010000u
#define KC_AGING_CURSOR_SHIFT     0
#define KC_AGING_CURSOR_MASK      0x00003FFFu
#define KC_AGING_PASSES_SHIFT     16
#define KC_AGING_PASSES_MASK      0xFFFF0000u
#define KC_AGING_ROW_STEPS        8192u
#define KC_AGING_STEPS            8256u

/* HIT_WIN_ADDR and HIT_WIN_DATA */
#define KC_HIT_WIN_ROW_SHIFT      0
#define KC_HIT_WIN_ROW_MASK       0x000003FFu
#define KC_HIT_WIN_BANK_SHIFT     10
#define KC_HIT_WIN_BANK_MASK      0x00001C00u
#define KC_HIT_WIN_STASH_IDX_MASK 0x0000003Fu
#define KC_HIT_WIN_STASH_SHIFT    16
#define KC_HIT_WIN_STASH_MASK     0x00010000u
#define KC_HIT_WIN_VALID_SHIFT    31
#define KC_HIT_WIN_VALID_MASK     0x80000000u
#define KC_HIT_WIN_BITS_MASK      0x00000FFFu
#define KC_HIT_SLOT_SHIFT(s)      (3u * (unsigned)(s))
#define KC_HIT_BIT_MASK           0x1u
#define KC_HIT_AGE_SHIFT          1
#define KC_HIT_AGE_MASK           0x6u

/* ACL_HIT_WIN_ADDR and ACL_HIT_WIN_DATA */
#define KC_ACL_HIT_WIN_WORD_SHIFT 0
#define KC_ACL_HIT_WIN_WORD_MASK  0x000001FFu
#define KC_ACL_HIT_WIN_VALID_SHIFT 30
#define KC_ACL_HIT_WIN_VALID_MASK 0x40000000u
#define KC_ACL_HIT_WIN_CLEAR_SHIFT 31
#define KC_ACL_HIT_WIN_CLEAR_MASK 0x80000000u
#define KC_ACL_HIT_BANK_WORDS     8u
#define KC_ACL_HIT_OVF_WORD       256u
#define KC_ACL_HIT_WORDS          264u
#define KC_ACL_HIT_WORD(bank, row) (KC_ACL_HIT_BANK_WORDS * (unsigned)(bank) + (unsigned)(row) / 8u)
#define KC_ACL_HIT_BIT(row, slot)  (4u * ((unsigned)(row) % 8u) + (unsigned)(slot))
#define KC_ACL_HIT_OVF_WORD_OF(i)  (KC_ACL_HIT_OVF_WORD + (unsigned)(i) / 32u)
#define KC_ACL_HIT_OVF_BIT(i)      ((unsigned)(i) % 32u)

/* LPM_SPLIT */
#define KC_LPM_SPLIT_MASK         0x00001FFFu
#define KC_LPM_SPLIT_RESET        6144u

/* table ids */
#define KC_TABLE_EM               0u

/* WIN_CTRL */
#define KC_WIN_CTRL_OP_SHIFT      30
#define KC_WIN_CTRL_OP_MASK       0xC0000000u
#define KC_WIN_CTRL_INDEX_SHIFT   0
#define KC_WIN_CTRL_INDEX_MASK    0x0000003Fu
#define KC_WIN_OP_PROFILE         1u
#define KC_WIN_OP_RANGE           2u
#define KC_WIN_WORDS              32u
#define KC_PROFILE_WORDS          30u
#define KC_PROFILE_N              64u
#define KC_RANGE_N                16u

/* range checker, WIN_DATA[0] and RANGE_BOUNDS */
#define KC_RANGE_LOW_SHIFT        0
#define KC_RANGE_LOW_MASK         0x0000FFFFu
#define KC_RANGE_HIGH_SHIFT       16
#define KC_RANGE_HIGH_MASK        0xFFFF0000u

/* range checker, WIN_DATA[1] and RANGE_SEL */
#define KC_RANGE_ENABLE_SHIFT     31
#define KC_RANGE_ENABLE_MASK      0x80000000u
#define KC_RANGE_PV_BYTE_SHIFT    0
#define KC_RANGE_PV_BYTE_MASK     0x0000003Fu

/* profile row bit positions */
#define KC_PROFILE_BITS           960u
#define KC_PROF_EM_FIRST_BIT      959u
#define KC_PROF_EM_FALLBACK_BIT   958u
#define KC_PROF_EM_ENABLE_BIT     957u
#define KC_PROF_EM_WIDE_BIT       956u
#define KC_PROF_LPM_ENABLE_BIT    955u
#define KC_PROF_LPM_IPV6_BIT      954u
#define KC_PROF_ACL_ENABLE_BIT    953u
#define KC_PROF_ACL_WIDE_BIT      952u
#define KC_PROF_LPM_VRF_LSB       940u
#define KC_PROF_LPM_VRF_BITS      12u
#define KC_PROF_RANGE_MASK_LSB    924u
#define KC_PROF_RANGE_MASK_BITS   16u
#define KC_PROF_SEL_BITS          14u
#define KC_PROF_EM_SEL_LSB(i)     (672u + 14u * (unsigned)(i))
#define KC_PROF_LPM_SEL_LSB(i)    (532u + 14u * (unsigned)(i))
#define KC_PROF_ACL_SEL_LSB(i)    (14u * (unsigned)(i))
#define KC_PROF_EM_SEL_N          18u
#define KC_PROF_LPM_SEL_N         10u
#define KC_PROF_ACL_SEL_N         38u
#define KC_SEL_PV_BYTE_SHIFT      8
#define KC_SEL_PV_BYTE_MASK       0x3F00u
#define KC_SEL_MASK_SHIFT         0
#define KC_SEL_MASK_MASK          0x00FFu

/* counter indices */
#define KC_CNT_LOOKUPS            0u
#define KC_CNT_EM_HITS            1u
#define KC_CNT_STASH_HITS         2u
#define KC_CNT_LPM_HITS           3u
#define KC_CNT_ACL_HITS           4u
#define KC_CNT_ECC_CORRECTED      5u
#define KC_CNT_ECC_UNCORRECTABLE  6u
#define KC_CNT_COMMANDS           7u
#define KC_CNT_RECEIPTS(code)     (8u + (unsigned)(code))
#define KC_CNT_COMMITS            17u
#define KC_CNT_ABORTS             18u
#define KC_CNT_AGED               19u
#define KC_CNT_MNT_STALLS         20u
#define KC_CNT_HIT_DROPS          21u
#define KC_CNT_N                  22u

/* opcodes */
#define KC_OP_BEGIN               0x01u
#define KC_OP_COMMIT              0x02u
#define KC_OP_ABORT               0x03u
#define KC_OP_EM_INSERT           0x10u
#define KC_OP_EM_DELETE           0x11u
#define KC_OP_LPM_INSERT          0x20u
#define KC_OP_LPM_DELETE          0x21u
#define KC_OP_ACL_INSERT          0x30u
#define KC_OP_ACL_DELETE          0x31u
#define KC_OP_ACL_GROUP           0x32u
#define KC_OP_REHASH              0x40u
#define KC_OP_SET_SPLIT           0x41u
#define KC_OP_AUDIT               0x42u
#define KC_OP_AGED                0x50u

/* command flags */
#define KC_FLAG_EM_WIDE           0x01u
#define KC_FLAG_EM_STATIC         0x02u
#define KC_FLAG_ALL_OR_NOTHING    0x01u
#define KC_FLAG_LPM_IPV6          0x01u
#define KC_FLAG_REHASH_WAY_B      0x01u

/* receipt codes */
#define KC_RC_OK                  0u
#define KC_RC_TABLE_FULL          1u
#define KC_RC_CHAIN_TOO_LONG      2u
#define KC_RC_UNSUPPORTED_MASK    3u
#define KC_RC_NOT_FOUND           4u
#define KC_RC_UNCORRECTABLE       5u
#define KC_RC_ABORTED             6u
#define KC_RC_TXN_TOO_LARGE       7u
#define KC_RC_BAD_COMMAND         8u
#define KC_RC_N                   9u

/* command header, beat 0 */
#define KC_CMD_OPCODE_SHIFT       56
#define KC_CMD_OPCODE_MASK        0xFF00000000000000ull
#define KC_CMD_FLAGS_SHIFT        48
#define KC_CMD_FLAGS_MASK         0x00FF000000000000ull
#define KC_CMD_COOKIE_SHIFT       32
#define KC_CMD_COOKIE_MASK        0x0000FFFF00000000ull
#define KC_CMD_ARG_SHIFT          0
#define KC_CMD_ARG_MASK           0x00000000FFFFFFFFull

/* command arguments */
#define KC_ARG_EM_RESULT_SHIFT    0
#define KC_ARG_EM_RESULT_MASK     0x00FFFFFFu
#define KC_ARG_LPM_NEXTHOP_SHIFT  0
#define KC_ARG_LPM_NEXTHOP_MASK   0x0000FFFFu
#define KC_ARG_LPM_LEN_SHIFT      16
#define KC_ARG_LPM_LEN_MASK       0x007F0000u

/* command beats */
#define KC_EM_NARROW_BEATS        3u
#define KC_EM_WIDE_BEATS          4u
#define KC_LPM_BEATS              3u
#define KC_LPM_VRF_MASK           0x0000000000000FFFull
#define KC_EM_NARROW_LAST_MASK    0x00000000000000FFull
#define KC_EM_WIDE_LAST_MASK      0x000000000000FFFFull

/* receipt, one beat */
#define KC_RCPT_OPCODE_SHIFT      56
#define KC_RCPT_OPCODE_MASK       0xFF00000000000000ull
#define KC_RCPT_CODE_SHIFT        48
#define KC_RCPT_CODE_MASK         0x00FF000000000000ull
#define KC_RCPT_COOKIE_SHIFT      32
#define KC_RCPT_COOKIE_MASK       0x0000FFFF00000000ull
#define KC_RCPT_EPOCH_SHIFT       16
#define KC_RCPT_EPOCH_MASK        0x00000000FFFF0000ull
#define KC_RCPT_INFO_SHIFT        0
#define KC_RCPT_INFO_MASK         0x000000000000FFFFull

/* AGED receipt: info bits, key beats as in EM_INSERT */
#define KC_AGED_INFO_WIDE         0x0001u
#define KC_AGED_INFO_STASH        0x0002u
#define KC_AGED_NARROW_BEATS      3u
#define KC_AGED_WIDE_BEATS        4u

/* queues */
#define KC_CMD_QUEUE_BEATS        64u
#define KC_RCPT_QUEUE_BEATS       64u

#endif
