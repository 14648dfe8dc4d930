/* Reference model of the order-entry engine, its venue and the frame codec, called over DPI-C. */
#ifndef SPTR_OE_MODEL_H
#define SPTR_OE_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* FRAME CODEC */

typedef struct {
    uint64_t dst_mac;     /* byte 0 on the wire in bits 47:40 */
    uint64_t src_mac;
    uint16_t ethertype;
    uint8_t tos;          /* DSCP 7:2, ECN 1:0 */
    uint16_t ip_total;
    uint16_t ip_id;
    uint16_t ip_frag;     /* flags and fragment offset */
    uint8_t ttl;
    uint8_t protocol;
    uint16_t ip_checksum;
    uint32_t src_ip;      /* first octet in bits 31:24 */
    uint32_t dst_ip;
    uint16_t src_port;
    uint16_t dst_port;
    uint32_t seq;
    uint32_t ack;
    uint8_t data_offset;  /* 32-bit words */
    uint8_t flags;
    uint16_t window;
    uint16_t tcp_checksum;
    uint16_t urgent;
    int mss;              /* -1 when the option is absent */
} sptr_oe_hdr_t;

/* Decode results, in the order of the checks */
enum {
    SPTR_OE_P_OK = 0,
    SPTR_OE_P_ETHERTYPE = 1,    /* shorter than 14 bytes, or not IPv4 */
    SPTR_OE_P_IP_HEADER = 2,
    SPTR_OE_P_IP_CHECKSUM = 3,
    SPTR_OE_P_PROTOCOL = 4,
    SPTR_OE_P_TCP_HEADER = 5,
    SPTR_OE_P_TCP_CHECKSUM = 6
};

/* TCP flag bits */
enum {
    SPTR_OE_FIN = 0x01,
    SPTR_OE_SYN = 0x02,
    SPTR_OE_RST = 0x04,
    SPTR_OE_PSH = 0x08,
    SPTR_OE_ACK = 0x10
};

/* Field indices of the flat form used by the self-checks */
enum {
    SPTR_OE_F_DST_MAC, SPTR_OE_F_SRC_MAC, SPTR_OE_F_ETHERTYPE, SPTR_OE_F_TOS, SPTR_OE_F_IP_TOTAL,
    SPTR_OE_F_IP_ID, SPTR_OE_F_IP_FRAG, SPTR_OE_F_TTL, SPTR_OE_F_PROTOCOL, SPTR_OE_F_IP_CHECKSUM,
    SPTR_OE_F_SRC_IP, SPTR_OE_F_DST_IP, SPTR_OE_F_SRC_PORT, SPTR_OE_F_DST_PORT, SPTR_OE_F_SEQ,
    SPTR_OE_F_ACK, SPTR_OE_F_DATA_OFFSET, SPTR_OE_F_FLAGS, SPTR_OE_F_WINDOW,
    SPTR_OE_F_TCP_CHECKSUM, SPTR_OE_F_URGENT, SPTR_OE_F_MSS, SPTR_OE_F_PAYLOAD_OFFSET,
    SPTR_OE_F_PAYLOAD_LENGTH, SPTR_OE_F_COUNT
};

/* Ones' complement sum of big-endian 16-bit words, an odd last byte padded with zero */
uint32_t sptr_oe_p_sum(const uint8_t *data, int length, uint32_t sum);
uint16_t sptr_oe_p_fold(uint32_t sum);
/* Checksum field values, computed with the field itself taken as zero */
uint16_t sptr_oe_p_ip_checksum(const uint8_t *ip_header);
uint16_t sptr_oe_p_tcp_checksum(uint32_t src_ip, uint32_t dst_ip, const uint8_t *segment,
                                int length);
/* Frame without FCS from a header and payload; fills ip_total, data_offset and both checksums
   into hdr and returns the frame length (54, or 58 with MSS, plus the payload) */
int sptr_oe_p_encode(sptr_oe_hdr_t *hdr, const uint8_t *payload, int length, uint8_t *frame);
int sptr_oe_p_decode(const uint8_t *frame, int length, sptr_oe_hdr_t *hdr, int *payload_offset,
                     int *payload_length);
int sptr_oe_p_encode_flat(uint64_t *fields, const uint8_t *payload, int length, uint8_t *frame);
int sptr_oe_p_decode_flat(const uint8_t *frame, int length, uint64_t *fields);
/* Beat of a byte stream: byte i of the beat in bits 8i+7:8i */
uint64_t sptr_oe_p_beat(const uint8_t *bytes, int length, int index, int *keep, int *last);

/* SET-UP */

/* Resets the engine model, the venue and the network. Sizes as the top's parameters. */
void sptr_oe_reset(int sess_aw, int sbuf_aw, int desc_aw, int seed);
/* Every register write the testbench makes, with the cycle its write was accepted */
void sptr_oe_reg_write(int address, uint32_t data, uint64_t cycle);
/* Receive buffer size, 2^rbuf_aw words of 16 bytes (RBUF_AW, 10 unless set) */
void sptr_oe_set_rx_buffer(int rbuf_aw);
/* Uncertainty windows of internal timing the specification leaves open, in cycles */
void sptr_oe_set_window(int which, int cycles);
enum {
    SPTR_OE_WIN_CTL = 0,      /* segment last beat to its effect on session state, snd_una, snd_wnd */
    SPTR_OE_WIN_RECLAIM = 1,  /* resolution or acknowledgement to freed buffer space */
    SPTR_OE_WIN_COMMAND = 2,  /* command write to its effect on intake */
    SPTR_OE_WIN_READ_AHEAD = 3, /* m_rx beats delivery may read ahead of the packet at its head,
                                   freeing their words early; in beats, no bound unless set */
    SPTR_OE_WIN_TIMER_LATE = 4, /* a timer-driven frame may start this late after its expiry */
    SPTR_OE_WIN_RTT_SLACK = 5,  /* ticks of rounding allowed in the RTO either way */
    SPTR_OE_WIN_COUNT = 6
};
/* HOST_AW of the top, 8 unless set */
void sptr_oe_set_host_fifo(int host_aw);

/* VENUE */

void sptr_oe_v_config(int session, uint64_t mac, uint32_t ip, int port, uint32_t iss, int mss,
                      int window);
void sptr_oe_v_set_rcv_window(int session, int window, uint64_t cycle);
void sptr_oe_v_set_ack_delay(int session, int cycles);
void sptr_oe_v_set_rto(int session, int cycles, int max_cycles);
void sptr_oe_v_set_shrink(int session, int on);             /* RFC 9293 3.8.6 allows it, off by default */
void sptr_oe_v_set_segment_min(int session, int bytes);
void sptr_oe_v_rx_error_next(int session);                  /* its next frame ends with the MAC error flag */
void sptr_oe_v_set_segment_max(int session, int bytes);
void sptr_oe_v_set_close_on_fin(int session, int on);
void sptr_oe_v_send(int session, int bytes, uint64_t cycle);
void sptr_oe_v_close(int session, uint64_t cycle);
void sptr_oe_v_abort(int session, uint64_t cycle);
/* Impairments per session and direction, drawn from the seed of sptr_oe_reset */
void sptr_oe_v_set_impair(int session, int to_engine, int kind, int percent);
enum {
    SPTR_OE_IMP_LOSS = 0,
    SPTR_OE_IMP_DUPLICATE = 1,
    SPTR_OE_IMP_REORDER = 2,    /* held back behind the session's next frame */
    SPTR_OE_IMP_CORRUPT = 3,    /* one bit of the TCP part flipped */
    SPTR_OE_IMP_MAC_ERROR = 4,  /* to the engine only */
    SPTR_OE_IMP_KINDS = 5
};
void sptr_oe_v_drop_next(int session, int to_engine, int count);
/* The next frames to the venue of a session are kept, in order, until released */
void sptr_oe_v_keep_next(int session, int count);
void sptr_oe_v_release(int session, uint64_t cycle);
void sptr_oe_v_set_silent(int session, int on);             /* takes nothing, sends nothing */
void sptr_oe_v_set_probe_answer(int session, int on);       /* on by default */
void sptr_oe_v_send_rst(int session, int offset, int with_ack, uint64_t cycle);
void sptr_oe_v_send_syn(int session, uint64_t cycle);
/* One answer to a SYN that the listening venue has not taken: a SYN-ACK at its ISS with its MSS
   and window, or with rst set an RST ACK at sequence 0, carrying the given ACK number. It leaves
   ahead of the venue's own frames, and the venue goes on listening. */
void sptr_oe_v_send_answer(int session, int rst, uint32_t ack, uint64_t cycle);
/* One segment that session control must drop and answer at once, sent ahead of the venue's own
   frames and built from its state as it leaves; the venue's state is left as it was */
void sptr_oe_v_send_stray(int session, int kind, int offset, uint64_t cycle);
enum {
    SPTR_OE_STRAY_ACK_AHEAD = 0,     /* pure ACK at rcv_nxt + offset, beyond what was received */
    SPTR_OE_STRAY_DATA_AHEAD = 1,    /* payload starting offset bytes beyond snd_nxt */
    SPTR_OE_STRAY_RST_IN_WINDOW = 2, /* RST ACK at snd_nxt + offset, challenged */
    SPTR_OE_STRAY_FIN_AGAIN = 3,     /* the FIN already sent, once more */
    SPTR_OE_STRAY_DATA_OLD = 4,      /* the last payload bytes sent, once more */
    SPTR_OE_STRAY_KINDS = 5
};
#define SPTR_OE_STRAY_BYTES 16
/* The next SYN refused with an RST: 1 RST ACK of the SYN, 2 with ACK one beyond, 3 without the
   ACK flag, 0 answered as usual */
void sptr_oe_v_set_refuse(int session, int mode);
/* A frame for the host on s_mac, sent ahead of the venues' frames */
void sptr_oe_v_host_frame(int kind, int length, uint64_t cycle);
enum {
    SPTR_OE_HOST_NOT_IP = 0,    /* EtherType 0x0806 */
    SPTR_OE_HOST_UDP = 1,       /* IPv4 to LOCAL_IP, not TCP */
    SPTR_OE_HOST_NO_PORT = 2,   /* TCP to LOCAL_IP on ports of no session */
    SPTR_OE_HOST_CLOSED = 3     /* TCP on the ports of session 0, meant for a CLOSED session */
};
int sptr_oe_v_state(int session);
int sptr_oe_v_rx_length(int session);             /* bytes received in order */
int sptr_oe_v_rx_byte(int session, int offset);
int sptr_oe_v_tx_length(int session);             /* report bytes queued so far */
int sptr_oe_v_tx_acked(int session);              /* report bytes acknowledged by the engine */
uint32_t sptr_oe_v_count(int session, int kind);
enum {
    SPTR_OE_VC_SEGMENTS_IN = 0,   /* engine segments taken */
    SPTR_OE_VC_SEGMENTS_OUT = 1,  /* venue frames sent */
    SPTR_OE_VC_DUP_BYTES = 2,     /* engine bytes received again, equal to the first copy */
    SPTR_OE_VC_GAPS = 3,          /* engine segments starting beyond rcv_nxt */
    SPTR_OE_VC_OUT_OF_WINDOW = 4, /* engine segments outside the current window */
    SPTR_OE_VC_RETRANSMITS = 5,   /* venue segments sent again */
    SPTR_OE_VC_PROBES = 6,        /* zero-window probes answered */
    SPTR_OE_VC_RESETS = 7,        /* RSTs received from the engine */
    SPTR_OE_VC_FAST_RETRANSMITS = 8, /* third duplicate ACKs answered */
    SPTR_OE_VC_FINS = 9,          /* engine FINs received, resent ones included */
    SPTR_OE_VC_PROBES_SEEN = 10,  /* engine probes received, answered or not */
    SPTR_OE_VC_CHALLENGES = 11,   /* challenge ACKs received after an RST or SYN of the venue */
    SPTR_OE_VC_SYNS = 12,         /* engine SYNs received */
    SPTR_OE_VC_LOST = 13,         /* frames lost by the impairments, both directions */
    SPTR_OE_VC_COUNT = 14
};

/* Loss, duplication, reordering and corruption act here: the hook sees every frame bound for
   the engine (to_engine 1) or the venue (0) and may change it or return 0 to drop it. */
typedef int (*sptr_oe_net_hook_t)(int to_engine, uint8_t *frame, int *length, uint64_t cycle,
                                  void *context);
void sptr_oe_set_net_hook(sptr_oe_net_hook_t hook, void *context);

/* MAC, ENGINE TO VENUE */

/* Every beat the MAC takes from m_mac, with the cycle it was first offered and the cycle it
   was taken; returns the frame's class on its last beat, else 0 */
int sptr_oe_mac_tx_beat(uint64_t data, int keep, int last, int bad_fcs, uint64_t offered,
                        uint64_t cycle);
enum {
    SPTR_OE_TX_NONE = 0,
    SPTR_OE_TX_MESSAGE = 1,
    SPTR_OE_TX_CONTROL = 2,
    SPTR_OE_TX_RETRANSMIT = 3,
    SPTR_OE_TX_OTHER = 4,   /* not a session's frame: compared with s_host by the testbench */
    SPTR_OE_TX_ERROR = 5
};
/* Last frame of class OTHER, for the host comparison */
int sptr_oe_mac_other_length(void);
uint64_t sptr_oe_mac_other_beat(int index);

/* MAC, VENUE TO ENGINE */

/* Beats of the next frame for s_mac ready at this cycle, 0 when none */
int sptr_oe_mac_rx_poll(uint64_t cycle);
/* Beat of that frame; the beat with last set must be driven in the cycle given */
uint64_t sptr_oe_mac_rx_beat(int index, uint64_t cycle, int *keep, int *last, int *error);

/* ENGINE PORTS */

void sptr_oe_app_beat(uint64_t data, int keep, int last, uint32_t tuser, uint64_t cycle);
void sptr_oe_vrd(uint32_t data, uint64_t cycle);
/* Checks one status record; returns 1 when it matches, with the model's record in expected */
int sptr_oe_sts(uint64_t record, uint64_t cycle, uint64_t *expected);
void sptr_oe_rx_beat(uint64_t data, int keep, int last, int dest, int user, uint64_t cycle);
/* Every s_host beat accepted and every m_host beat taken */
void sptr_oe_host_tx_beat(uint64_t data, int keep, int last, uint64_t cycle);
void sptr_oe_host_rx_beat(uint64_t data, int keep, int last, int user, uint64_t cycle);
/* A stored bit flipped by the testbench: ram as in the PARITY register (1 send buffer, 2
   receive buffer, 3 descriptors, 4 host FIFO receive side, 5 transmit side), or 6 for a
   length word of the transmit-side host FIFO; which is the index of the message since reset
   for 1 and 3, and of the s_host frame since reset for 6 */
void sptr_oe_parity(int ram, int session, int which, uint64_t cycle);
/* Every register read; returns 1 when the value is one the specification allows then */
int sptr_oe_reg_read(int address, uint32_t data, uint64_t cycle, uint32_t *expected);
/* Every EVENT read; returns 1 when it matches */
int sptr_oe_event(uint32_t word, uint64_t cycle, uint32_t *expected);

/* RESULTS */

int sptr_oe_m_state(int session);
uint32_t sptr_oe_m_snd_nxt(int session);
uint32_t sptr_oe_m_snd_una(int session);
uint32_t sptr_oe_m_rcv_nxt(int session);
int sptr_oe_m_messages(void);                     /* messages taken */
int sptr_oe_m_pending(void);                      /* messages without a status record */
uint32_t sptr_oe_m_count(int outcome);            /* status records checked per outcome */
int sptr_oe_m_owed(void);                         /* verdicts owed by resolved messages */
uint32_t sptr_oe_m_session_count(int session, int outcome);
uint32_t sptr_oe_m_retransmits(int session);      /* frames that repeated a committed segment */
/* Frames dropped on receive per cause of the register map, at least and at most, where the
   specification leaves a count open or a frame's room is still in doubt */
void sptr_oe_m_drops(int cause, uint32_t *least, uint32_t *most);
/* Any counter register by address, at least and at most */
void sptr_oe_m_counter(int address, uint32_t *least, uint32_t *most);
int sptr_oe_m_events_left(void);
void sptr_oe_m_rto(int session, int *least, int *most);
int sptr_oe_errors(void);
const char *sptr_oe_error(int index);             /* first 64 are kept */
void sptr_oe_set_verbose(int on);                 /* print each error as it is found */
/* End of a test with traffic stopped: every record seen, each session's venue stream equal to
   its SENT messages, m_rx equal to the venue's stream; returns the errors so far */
int sptr_oe_final(uint64_t cycle);

#ifdef __cplusplus
}
#endif

#endif
