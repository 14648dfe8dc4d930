#ifndef SPTR_OE_REGS_H
#define SPTR_OE_REGS_H

#include <stdint.h>

/* Byte offsets on the register port */
#define SPTR_OE_ID             0x000u
#define SPTR_OE_CONTROL        0x004u
#define SPTR_OE_STATUS         0x008u
#define SPTR_OE_PARITY         0x00Cu
#define SPTR_OE_LOCAL_MAC_HI   0x010u
#define SPTR_OE_LOCAL_MAC_LO   0x014u
#define SPTR_OE_LOCAL_IP       0x018u
#define SPTR_OE_IP_CFG         0x01Cu
#define SPTR_OE_SPEC_DELAY     0x020u
#define SPTR_OE_ACK_DELAY      0x024u
#define SPTR_OE_PRESCALE       0x028u
#define SPTR_OE_RTO_INIT       0x02Cu
#define SPTR_OE_RTO_MIN        0x030u
#define SPTR_OE_RTO_MAX        0x034u
#define SPTR_OE_RETRY_MAX      0x038u
#define SPTR_OE_TIME_WAIT      0x03Cu
#define SPTR_OE_MAC_RATE       0x040u
#define SPTR_OE_LOCAL_MSS      0x044u
#define SPTR_OE_EVENT          0x048u
#define SPTR_OE_IRQ_ENABLE     0x04Cu

#define SPTR_OE_ID_VALUE       0x53504F45u

/* Counters, read only, cleared by reset */
#define SPTR_OE_CNT_OUTCOME(code)  (0x100u + 4u * (uint32_t)(code))   /* outcomes 0 to 9 */
#define SPTR_OE_CNT_DROP(cause)    (0x140u + 4u * (uint32_t)(cause))  /* causes 0 to 8 */
#define SPTR_OE_CNT_HOST_RX    0x180u
#define SPTR_OE_CNT_HOST_TX    0x184u
#define SPTR_OE_CNT_PAIRING    0x188u
#define SPTR_OE_CNT_HOST_TX_DROP 0x18Cu  /* frames from s_host over 1,514 bytes, dropped */
#define SPTR_OE_CNT_SESSION(s) (0x200u + 16u * (uint32_t)(s))
#define SPTR_OE_CNT_SESS_SENT  0x0u
#define SPTR_OE_CNT_SESS_RTX   0x4u
#define SPTR_OE_CNT_SESS_RCVD  0x8u

/* Session blocks */
#define SPTR_OE_SESSION(s)     (0x400u + 64u * (uint32_t)(s))
#define SPTR_OE_SESS_REG(s, offset) (SPTR_OE_SESSION(s) + (uint32_t)(offset))
#define SPTR_OE_SR_CFG           0x00u  /* configuration, written in CLOSED only */
#define SPTR_OE_SR_REMOTE_MAC_HI 0x04u
#define SPTR_OE_SR_REMOTE_MAC_LO 0x08u
#define SPTR_OE_SR_REMOTE_IP     0x0Cu
#define SPTR_OE_SR_PORTS         0x10u
#define SPTR_OE_SR_ISS           0x14u
#define SPTR_OE_SR_RCV_WND       0x18u
#define SPTR_OE_SR_INFLIGHT      0x1Cu
#define SPTR_OE_SR_COMMAND       0x20u
#define SPTR_OE_SR_STATE         0x24u
#define SPTR_OE_SR_SND_UNA       0x28u
#define SPTR_OE_SR_SND_NXT       0x2Cu
#define SPTR_OE_SR_RCV_NXT       0x30u
#define SPTR_OE_SR_WINDOW        0x34u

/* CONTROL */
#define SPTR_OE_CONTROL_TX_EN     (1u << 0)
#define SPTR_OE_CONTROL_RX_EN     (1u << 1)
#define SPTR_OE_CONTROL_PAR_CLEAR (1u << 2)  /* clears STATUS bits 1 and 2 and PARITY, reads 0 */

/* STATUS */
#define SPTR_OE_STATUS_EVENT   (1u << 0)
#define SPTR_OE_STATUS_EV_LOST (1u << 1)
#define SPTR_OE_STATUS_PARITY  (1u << 2)

/* PARITY */
#define SPTR_OE_PARITY_RAM(v)  ((uint32_t)(v) & 0xFu)
#define SPTR_OE_PARITY_ADDR(v) (((uint32_t)(v) >> 8) & 0xFFFFFFu)
#define SPTR_OE_PARITY_HOST_TX (1u << 31)  /* host FIFO word on the transmit side */
#define SPTR_OE_RAM_SEND_BUF   1u
#define SPTR_OE_RAM_RECV_BUF   2u
#define SPTR_OE_RAM_DESC       3u
#define SPTR_OE_RAM_HOST_FIFO  4u

/* Address words: byte 0 of a MAC address is the first on the wire */
#define SPTR_OE_MAC_HI(b0, b1) ((((uint32_t)(b0) & 0xFFu) << 8) | ((uint32_t)(b1) & 0xFFu))
#define SPTR_OE_MAC_LO(b2, b3, b4, b5) \
  ((((uint32_t)(b2) & 0xFFu) << 24) | (((uint32_t)(b3) & 0xFFu) << 16) | \
   (((uint32_t)(b4) & 0xFFu) << 8) | ((uint32_t)(b5) & 0xFFu))
#define SPTR_OE_IPV4(a, b, c, d) SPTR_OE_MAC_LO(a, b, c, d)

/* IP_CFG */
#define SPTR_OE_IP_CFG_WORD(ttl, dscp) \
  ((((uint32_t)(dscp) & 0x3Fu) << 8) | ((uint32_t)(ttl) & 0xFFu))

/* Session CFG and PORTS */
#define SPTR_OE_CFG_SEND_EN    (1u << 0)
#define SPTR_OE_PORTS_WORD(local, remote) \
  ((((uint32_t)(local) & 0xFFFFu) << 16) | ((uint32_t)(remote) & 0xFFFFu))

/* Session WINDOW read-back */
#define SPTR_OE_WINDOW_WND(v)  ((uint32_t)(v) & 0xFFFFu)
#define SPTR_OE_WINDOW_MSS(v)  (((uint32_t)(v) >> 16) & 0xFFFFu)

/* EVENT, popped by the read */
#define SPTR_OE_EVENT_VALID    (1u << 31)
#define SPTR_OE_EVENT_SESS(v)  (((uint32_t)(v) >> 8) & 0xFu)
#define SPTR_OE_EVENT_CODE(v)  ((uint32_t)(v) & 0xFu)

/* Reset values */
#define SPTR_OE_RST_TTL        64u
#define SPTR_OE_RST_SPEC_DELAY 32u
#define SPTR_OE_RST_ACK_DELAY  480u
#define SPTR_OE_RST_PRESCALE   479u
#define SPTR_OE_RST_RTO_INIT   1000u
#define SPTR_OE_RST_RTO_MIN    200u
#define SPTR_OE_RST_RTO_MAX    60000u
#define SPTR_OE_RST_RETRY_MAX  8u
#define SPTR_OE_RST_TIME_WAIT  1000u
#define SPTR_OE_RST_MAC_RATE   10066u
#define SPTR_OE_RST_LOCAL_MSS  1460u
#define SPTR_OE_RST_INFLIGHT   0xFFFFu

/* Session commands */
#define SPTR_OE_CMD_OPEN       1u
#define SPTR_OE_CMD_CLOSE      2u
#define SPTR_OE_CMD_ABORT      3u

/* Session states */
#define SPTR_OE_ST_CLOSED      0u
#define SPTR_OE_ST_SYN_SENT    1u
#define SPTR_OE_ST_ESTABLISHED 2u
#define SPTR_OE_ST_FIN_WAIT_1  3u
#define SPTR_OE_ST_FIN_WAIT_2  4u
#define SPTR_OE_ST_CLOSING     5u
#define SPTR_OE_ST_TIME_WAIT   6u
#define SPTR_OE_ST_CLOSE_WAIT  7u
#define SPTR_OE_ST_LAST_ACK    8u

/* Event codes */
#define SPTR_OE_EV_OPENED      1u
#define SPTR_OE_EV_OPEN_FAILED 2u
#define SPTR_OE_EV_PEER_FIN    3u
#define SPTR_OE_EV_CLOSED      4u
#define SPTR_OE_EV_PEER_RST    5u
#define SPTR_OE_EV_RETRY_RESET 6u
#define SPTR_OE_EV_PAIRING     7u
#define SPTR_OE_EV_PARITY      8u
#define SPTR_OE_EV_ABORTED     9u

/* Message outcomes, also the outcome counter index */
#define SPTR_OE_OUT_SENT       0u
#define SPTR_OE_OUT_DROPPED    1u
#define SPTR_OE_OUT_LATE       2u
#define SPTR_OE_OUT_PAIRING    3u
#define SPTR_OE_OUT_STATE      4u
#define SPTR_OE_OUT_LENGTH     5u
#define SPTR_OE_OUT_SPACE      6u
#define SPTR_OE_OUT_WINDOW     7u
#define SPTR_OE_OUT_PARITY     8u
#define SPTR_OE_OUT_CLOSED     9u
#define SPTR_OE_OUT_COUNT      10u

/* Receive drop causes, also the drop counter index */
#define SPTR_OE_DROP_MAC_ERROR    0u
#define SPTR_OE_DROP_ADDRESS      1u
#define SPTR_OE_DROP_IP_HEADER    2u
#define SPTR_OE_DROP_IP_CHECKSUM  3u
#define SPTR_OE_DROP_TCP_HEADER   4u
#define SPTR_OE_DROP_TCP_CHECKSUM 5u
#define SPTR_OE_DROP_NO_ROOM      6u
#define SPTR_OE_DROP_HOST_FULL    7u
#define SPTR_OE_DROP_SEGMENT      8u
#define SPTR_OE_DROP_COUNT        9u

#endif
