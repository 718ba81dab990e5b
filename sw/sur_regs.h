/* Surin-PTR register map for software (byte offsets on the AXI4-Lite port) */
#ifndef SUR_REGS_H
#define SUR_REGS_H

#define SUR_REG_ID            0x0000u
#define SUR_REG_VERSION       0x0004u
#define SUR_REG_CTRL          0x0008u
#define SUR_REG_STATUS        0x000Cu
#define SUR_REG_SESSION_KILL  0x0010u
#define SUR_REG_IRQ_STATUS    0x0014u
#define SUR_REG_IRQ_ENABLE    0x0018u
#define SUR_REG_STALE_NS_LO   0x0020u
#define SUR_REG_STALE_NS_HI   0x0024u
#define SUR_REG_REPEAT_NS_LO  0x0028u
#define SUR_REG_REPEAT_NS_HI  0x002Cu
#define SUR_REG_THR_INTERVAL  0x0030u
#define SUR_REG_THR_SESS      0x0034u
#define SUR_REG_THR_ACCT      0x0038u
#define SUR_REG_ERR_INFO      0x0040u
#define SUR_REG_ERR_ADDR      0x0044u
#define SUR_REG_ECC_SINGLES   0x0048u
#define SUR_REG_ECC_DOUBLES   0x004Cu
#define SUR_REG_NOTICE_DROPS  0x0050u
#define SUR_REG_SCRUB_PASSES  0x0054u
#define SUR_REG_STAMP         0x0060u
#define SUR_REG_SEQ_EXPECT(s) (0x0080u + 4u * (s))
#define SUR_REG_TBL_CMD       0x0100u
#define SUR_REG_TBL_ADDR      0x0104u
#define SUR_REG_TBL_STATUS    0x0108u
#define SUR_REG_TBL_DATA(w)   (0x0140u + 4u * (w))
#define SUR_REG_REASON_COUNT(r) (0x0400u + 4u * (r))

#define SUR_TBL_DATA_WORDS    16u
#define SUR_ID_VALUE          0x53505452u
#define SUR_VERSION_VALUE     0x00010100u

#define SUR_CTRL_GLOBAL_KILL  (1u << 0)
#define SUR_CTRL_SCRUB_EN     (1u << 1)

#define SUR_STATUS_INIT_DONE  (1u << 0)
#define SUR_STATUS_TBL_BUSY   (1u << 1)

#define SUR_IRQ_ECC_DOUBLE    (1u << 0)
#define SUR_IRQ_ALARM         (1u << 1)
#define SUR_IRQ_ECC_SINGLE    (1u << 2)
#define SUR_IRQ_NOTICE_DROP   (1u << 3)

#define SUR_TBL_CMD(table, write) (((unsigned)(table) & 0xFu) | ((write) ? (1u << 8) : 0u))

#define SUR_TBL_ST_BUSY       (1u << 0)
#define SUR_TBL_ST_DOUBLE     (1u << 1)
#define SUR_TBL_ST_SINGLE     (1u << 2)
#define SUR_TBL_ST_NOT_FOUND  (1u << 3)
#define SUR_TBL_ST_BAD_CMD    (1u << 4)

/* Table identifiers for SUR_REG_TBL_CMD */
#define SUR_TID_ACCOUNT   0u
#define SUR_TID_LIMIT     1u
#define SUR_TID_GROUP     2u
#define SUR_TID_SYMBOL    3u
#define SUR_TID_LOCK      4u
#define SUR_TID_EXPOSURE  5u
#define SUR_TID_POSITION  6u
#define SUR_TID_ORDER     7u
#define SUR_TID_INDEX     8u
#define SUR_TID_WASH      10u
#define SUR_TID_BUCKET    11u
#define SUR_TID_EXECID    12u
#define SUR_TID_LOCATE    14u

/* Further table identifiers, seen only in ERR_INFO and in ECC alarm details */
#define SUR_TID_FREE      9u
#define SUR_TID_WASH_LOC  13u

/* POSITION write and LOCATE: the symbol sits in TBL_DATA[15] bits [15:0] */
#define SUR_TBL_DATA_POS_SYMBOL 15u

/* LOCATE: signed delta in TBL_DATA bits [47:0], saturating sum */
#define SUR_LOCATE_BITS   48u
#define SUR_LOCATE_MAX    ((1LL << 47) - 1)
#define SUR_LOCATE_MIN    (-(1LL << 47))

/* Reason codes that rank out of numeric order: directly after POSITION (0x2A) */
#define SUR_RSN_POSITION  0x2Au
#define SUR_RSN_LOCATE    0x33u
#define SUR_RSN_LONG_SALE 0x34u

/* REASON_COUNT of the alarm and notice codes */
#define SUR_CODE_EV_FIRST   0x40u
#define SUR_CODE_ECC_SINGLE 0x48u
#define SUR_CODE_ECC_DOUBLE 0x49u

#endif
