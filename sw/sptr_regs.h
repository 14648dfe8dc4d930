#ifndef SPTR_REGS_H
#define SPTR_REGS_H

#include <stdint.h>

/* Byte offsets on the register port */
#define SPTR_ID              0x000u
#define SPTR_BUILD           0x004u
#define SPTR_CONTROL         0x008u
#define SPTR_STATUS          0x00Cu
#define SPTR_PARITY          0x010u
#define SPTR_INJECT          0x014u
#define SPTR_BUSDATE         0x018u
#define SPTR_SEQ_LAST        0x01Cu
#define SPTR_PRESCALE        0x020u
#define SPTR_TICK_LO         0x024u
#define SPTR_TICK_HI         0x028u

#define SPTR_INS_STAGE(w)    (0x100u + 4u * (uint32_t)(w))  /* words 0 to 6 */
#define SPTR_ACC_STAGE(w)    (0x140u + 4u * (uint32_t)(w))  /* words 0 to 10 */
#define SPTR_ISS_STAGE(w)    (0x180u + 4u * (uint32_t)(w))  /* words 0 to 2 */
#define SPTR_INS_CMD         0x1C0u
#define SPTR_ACC_CMD         0x1C4u
#define SPTR_ISS_CMD         0x1C8u
#define SPTR_INS_RDBK(w)     (0x200u + 4u * (uint32_t)(w))
#define SPTR_ACC_RDBK(w)     (0x240u + 4u * (uint32_t)(w))
#define SPTR_ISS_RDBK(w)     (0x280u + 4u * (uint32_t)(w))

#define SPTR_XACC_CMD        0x300u
#define SPTR_XACC_STATUS     0x304u
#define SPTR_XACC_A_LO       0x310u
#define SPTR_XACC_A_HI       0x314u
#define SPTR_XACC_B_LO       0x318u
#define SPTR_XACC_B_HI       0x31Cu
#define SPTR_XACC_RA_LO      0x320u
#define SPTR_XACC_RA_HI      0x324u
#define SPTR_XACC_RB_LO      0x328u
#define SPTR_XACC_RB_HI      0x32Cu

#define SPTR_COUNT(code)     (0x400u + 4u * (uint32_t)(code))  /* codes 0 to 19 */

#define SPTR_ID_VALUE        0x53505452u

/* Register port responses */
#define SPTR_RESP_OKAY       0u
#define SPTR_RESP_SLVERR     2u
#define SPTR_RESP_DECERR     3u

/* CONTROL */
#define SPTR_CONTROL_KILL    (1u << 0)

/* STATUS */
#define SPTR_STATUS_READY    (1u << 0)
#define SPTR_STATUS_PARITY   (1u << 1)
#define SPTR_STATUS_INS_BUSY (1u << 2)
#define SPTR_STATUS_ACC_BUSY (1u << 3)
#define SPTR_STATUS_ISS_BUSY (1u << 4)
#define SPTR_STATUS_XACC_BUSY (1u << 5)

/* PARITY, bit 0 is write 1 to clear */
#define SPTR_PARITY_VALID    (1u << 0)
#define SPTR_PARITY_TABLE(v) (((uint32_t)(v) >> 4) & 0xFu)
#define SPTR_PARITY_INDEX(v) (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Table IDs, used by PARITY and INJECT */
#define SPTR_TID_INSTR       0u
#define SPTR_TID_ACCT        1u
#define SPTR_TID_ISSUER      2u
#define SPTR_TID_AEXPO       3u
#define SPTR_TID_IEXPO       4u
#define SPTR_TID_BUCKET      5u
#define SPTR_INJECT_BIT(tid) (1u << (tid))

/* Table command write and read */
#define SPTR_CMD_COMMIT(index)   ((uint32_t)(index) & 0xFFFFu)
#define SPTR_CMD_READBACK(index) (0x80000000u | ((uint32_t)(index) & 0xFFFFu))
#define SPTR_CMD_BUSY        (1u << 0)
#define SPTR_CMD_RPERR       (1u << 1)

/* Exposure access command and status */
#define SPTR_XOP_READ        0u
#define SPTR_XOP_SET         1u
#define SPTR_XOP_ADJUST      2u
#define SPTR_XTARGET_ACCT    0u
#define SPTR_XTARGET_ISSUER  1u
#define SPTR_XACC_CMD_WORD(op, target, index) \
  ((((uint32_t)(op) & 3u) << 17) | (((uint32_t)(target) & 1u) << 16) | ((uint32_t)(index) & 0xFFFu))
#define SPTR_XACC_BUSY       (1u << 0)
#define SPTR_XACC_PERR       (1u << 1)

/* Date word */
#define SPTR_DATE(y, m, d) \
  ((((uint32_t)(y) & 0xFFFFu) << 16) | (((uint32_t)(m) & 0xFFu) << 8) | ((uint32_t)(d) & 0xFFu))

/* Instrument staging word 0 */
#define SPTR_INS0_ENABLED    (1u << 0)
#define SPTR_INS0_CONV(c)    (((uint32_t)(c) & 7u) << 1)
#define SPTR_INS0_FREQ(f)    (((uint32_t)(f) & 3u) << 4)
#define SPTR_INS0_EOM        (1u << 6)
#define SPTR_INS0_ISSUER(i)  (((uint32_t)(i) & 0x3FFu) << 16)

/* Instrument staging words 1 to 6 */
#define SPTR_INS_W_COUPON    1u
#define SPTR_INS_W_MATURITY  2u
#define SPTR_INS_W_DATED     3u
#define SPTR_INS_W_FIRST     4u
#define SPTR_INS_W_REFPRICE  5u
#define SPTR_INS_W_COLLAR    6u  /* bits 15:0, basis points */

/* Conventions and frequency codes */
#define SPTR_CONV_30_360     0u
#define SPTR_CONV_30E_360    1u
#define SPTR_CONV_ACT_360    2u
#define SPTR_CONV_ACT_365    3u
#define SPTR_CONV_ACT_ACT    4u
#define SPTR_FREQ_1          0u
#define SPTR_FREQ_2          1u
#define SPTR_FREQ_4          2u
#define SPTR_FREQ_12         3u

/* Account staging words */
#define SPTR_ACC0_ENABLED    (1u << 0)
#define SPTR_ACC0_KILL       (1u << 1)
#define SPTR_ACC_W_MAXFACE   1u  /* words 1 and 2, 40 bits */
#define SPTR_ACC_W_MAXNOT    3u  /* words 3 and 4 */
#define SPTR_ACC_W_BUYLIM    5u  /* words 5 and 6 */
#define SPTR_ACC_W_SELLLIM   7u  /* words 7 and 8 */
#define SPTR_ACC_W_RATE      9u  /* bits 15:0 */
#define SPTR_ACC_W_BURST     10u /* bits 15:0 */

/* Issuer staging words */
#define SPTR_ISS0_ENABLED    (1u << 0)
#define SPTR_ISS_W_LIMIT     1u  /* words 1 and 2 */

/* Reason codes, also the counter index */
#define SPTR_RSN_PASS            0u
#define SPTR_RSN_FRAMING         1u
#define SPTR_RSN_CRC             2u
#define SPTR_RSN_SEQUENCE        3u
#define SPTR_RSN_KILL_GLOBAL     4u
#define SPTR_RSN_PARITY          5u
#define SPTR_RSN_UNKNOWN         6u
#define SPTR_RSN_KILL_ACCOUNT    7u
#define SPTR_RSN_DATE_QTY        8u
#define SPTR_RSN_UNSUPPORTED     9u
#define SPTR_RSN_SETTLE_WINDOW   10u
#define SPTR_RSN_SETTLE_WEEKEND  11u
#define SPTR_RSN_SETTLE_MATURITY 12u
#define SPTR_RSN_MAX_FACE        13u
#define SPTR_RSN_PRICE_COLLAR    14u
#define SPTR_RSN_MAX_NOTIONAL    15u
#define SPTR_RSN_RATE            16u
#define SPTR_RSN_ACCOUNT_LIMIT   17u
#define SPTR_RSN_ISSUER_LIMIT    18u
#define SPTR_RSN_NO_HANDLE       19u
#define SPTR_RSN_COUNT           20u

/* Gate-X registers, unmapped in the Gate build */
#define SPTR_XSTATUS         0x030u
#define SPTR_XLOST           0x034u
#define SPTR_OOT_STAGE(w)    (0x1A0u + 4u * (uint32_t)(w))  /* words 0 to 5 */
#define SPTR_OOT_CMD         0x1CCu
#define SPTR_OOT_RDBK(w)     (0x2C0u + 4u * (uint32_t)(w))  /* words 0 to 5 */
#define SPTR_XCOUNT(outcome) (0x480u + 4u * (uint32_t)(outcome))  /* outcomes 0 to 10 */

/* BUILD in Gate-X */
#define SPTR_BUILD_GATE_X    (1u << 0)
#define SPTR_BUILD_HANDLE_AW(v) (((uint32_t)(v) >> 8) & 0x1Fu)

/* XSTATUS */
#define SPTR_XSTATUS_FREE(v) ((uint32_t)(v) & 0x7FFFu)
#define SPTR_XSTATUS_OOT_BUSY (1u << 16)
#define SPTR_XSTATUS_OVERFLOW (1u << 17)
#define SPTR_XLOST_COUNT(v)  ((uint32_t)(v) & 0x7FFFu)

/* Gate-X table IDs, used by PARITY and INJECT */
#define SPTR_TID_OOT         6u
#define SPTR_TID_RSV         7u
#define SPTR_TID_FNET        8u
#define SPTR_TID_FREE        9u

/* Exposure access targets in Gate-X: bit 16 is target bit 0, bit 19 target bit 1 */
#define SPTR_XTARGET_RSV     2u
#define SPTR_XTARGET_FNET    3u
#define SPTR_XACC_CMD_WORD_X(op, target, index) \
  ((((uint32_t)(op) & 3u) << 17) | ((((uint32_t)(target) >> 1) & 1u) << 19) | \
   (((uint32_t)(target) & 1u) << 16) | ((uint32_t)(index) & 0x3FFFu))

/* Open-order staging and read-back words */
#define SPTR_OOT0_OPEN       (1u << 0)
#define SPTR_OOT0_SELL       (1u << 1)
#define SPTR_OOT0_ISSUER(i)  (((uint32_t)(i) & 0x3FFu) << 16)
#define SPTR_OOT1_ACCOUNT(a) ((uint32_t)(a) & 0xFFFu)
#define SPTR_OOT1_INSTR(i)   (((uint32_t)(i) & 0x3FFFu) << 16)
#define SPTR_OOT_W_REMAINING 2u  /* words 2 and 3, 40 bits */
#define SPTR_OOT_W_PRICE     4u
#define SPTR_OOT_W_SETTLE    5u

/* Report types */
#define SPTR_RPT_FILL         0x11u
#define SPTR_RPT_PARTIAL      0x12u
#define SPTR_RPT_CANCEL       0x13u
#define SPTR_RPT_VENUE_REJECT 0x14u

/* Report outcomes, also the report counter index */
#define SPTR_XOUT_FILL           0u
#define SPTR_XOUT_PARTIAL        1u
#define SPTR_XOUT_CANCEL         2u
#define SPTR_XOUT_VENUE_REJECT   3u
#define SPTR_XOUT_OVERFILL       4u
#define SPTR_XOUT_NOT_OPEN       5u
#define SPTR_XOUT_FRAMING        6u
#define SPTR_XOUT_CRC            7u
#define SPTR_XOUT_ENTRY_PARITY   8u
#define SPTR_XOUT_UNPRICED       9u
#define SPTR_XOUT_EXPO_PARITY    10u
#define SPTR_XOUT_COUNT          11u

#endif
