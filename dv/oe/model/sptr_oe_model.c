#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sptr_oe_internal.h"

/* Outcomes and states, as in the specification's tables */
enum { SENT, DROPPED, LATE, PAIRING, STATE, LENGTH, SPACE, WINDOW, PARITY, CLOSED_OUT, OUTCOMES };
enum {
    DROP_MAC_ERROR, DROP_ADDRESS, DROP_IP_HEADER, DROP_IP_CHECKSUM, DROP_TCP_HEADER,
    DROP_TCP_CHECKSUM, DROP_NO_ROOM, DROP_HOST_FULL, DROP_SEGMENT, DROP_CAUSES
};
enum {
    S_CLOSED, S_SYN_SENT, S_ESTABLISHED, S_FIN_WAIT_1, S_FIN_WAIT_2, S_CLOSING, S_TIME_WAIT,
    S_CLOSE_WAIT, S_LAST_ACK
};

#define WORD_BYTES 16
#define PLAIN_LATENCY 4
#define VERDICT_LEAD 2
#define RCV_NXT_LATENCY 8
#define ERRORS_KEPT 64
#define NEVER UINT64_MAX
#define ACCEPT (1 << 15)
#define BIT(outcome) (1 << (outcome))
#define HOST_FRAME_MAX 1514
#define EVENT_FIFO 16
#define EVENT_LATENCY 16

/* Events, as in the specification's table */
enum {
    EV_OPENED = 1, EV_OPEN_FAILED, EV_PEER_FIN, EV_CLOSED, EV_PEER_RST, EV_RETRY_RESET,
    EV_PAIRING, EV_PARITY, EV_ABORTED
};

/* What the retransmission timer is running for */
enum { TM_OFF, TM_DATA, TM_PROBE, TM_SYN };

/* Session control state after one event, in effect from cycle + 1 at the earliest */
typedef struct {
    uint64_t cycle;
    uint64_t sure;          /* in force for certain from here, for changes made by timers */
    int state;
    int closing;            /* close or abort requested */
    int by_fin;             /* out of ESTABLISHED and CLOSE_WAIT through our own FIN */
    uint32_t snd_una;
    uint32_t snd_wnd;
    uint32_t rcv_nxt;
    int peer_mss;
} snapshot_t;

typedef struct {
    uint32_t seq;
    int offset;             /* in the committed stream */
    int length;
    int parity;             /* its send buffer word fails parity when read again */
    int message;
} segment_t;

/* ACK number of a session frame, kept while segments of the session wait to be judged */
typedef struct {
    uint64_t launch;
    uint32_t ack;
} ack_seen_t;

typedef struct {
    /* REGISTERS */
    int send_enable;
    uint64_t remote_mac;
    uint32_t remote_ip;
    int local_port;
    int remote_port;
    uint32_t iss;
    int rcv_wnd;
    int inflight;

    /* SESSION CONTROL */
    snapshot_t now;
    snapshot_t *history;
    int history_capacity;
    int history_count;
    uint32_t snd_nxt;
    int fin_sent;
    int open_pending;       /* open command taken in a state the model still shows as busy */
    uint64_t last_message_end;  /* T of the session's last message frame */

    /* COMMITTED STREAM */
    uint8_t *stream;
    int stream_capacity;
    int stream_length;
    segment_t *segments;
    int segment_capacity;
    int segment_count;

    /* RECEIVED STREAM */
    ack_seen_t *acks_seen;
    int acks_seen_capacity;
    int acks_seen_count;
    uint8_t *delivered;
    int delivered_capacity;
    int delivered_length;

    /* BUFFER SPACE, message numbers holding space in ring order */
    int *held;
    int held_capacity;
    int held_first;
    int held_count;
    uint64_t held_chain;    /* ring-order bound of the last message surely freed */

    /* INCARNATIONS AND RESETS */
    int incarnation;
    uint64_t open_cycle;
    int rst_owed;           /* an abort or a reset by parity owes an RST */
    int reset_closed;       /* this incarnation ended by a reset, not an orderly close */
    uint64_t closed_at;     /* last left for CLOSED, or NEVER */
    int rst_barred;         /* an abort in SYN_SENT sends none */
    uint32_t rst_old_seq;   /* an RST of the incarnation before may still start until */
    uint64_t rst_old_until;
    uint32_t snd_nxt_before;
    uint64_t snd_nxt_changed;

    /* RETRANSMISSION TIMER, RTO in ticks and the (re)start as a window of cycles */
    int timer;
    uint64_t start_lo;
    uint64_t start_hi;
    uint64_t prev_lo;       /* earliest expiry of the timer an ACK restarted or stopped */
    uint64_t prev_until;    /* that expiry could still come before the ACK took effect */
    int prev_sampled;       /* that ACK gave an RTT sample, which sets RTO after the expiry */
    int prev_sample_doubt;  /* that sample may not have been taken */
    int resend_stopped;     /* a resend seen while an ACK had stopped the timer */
    int prev_owed;          /* the walk of a counted expiry that an ACK overtook may still come */
    uint64_t prev_owed_since;
    uint64_t prev_kept;     /* a later ACK kept the record of prev_lo, first at this cycle, or 0 */
    int rto_lo;
    int rto_hi;
    double srtt_lo, srtt_hi, var_lo, var_hi;
    int have_srtt;
    int timing;             /* one segment is timed */
    uint32_t timed_end;
    uint64_t timed_start;
    int retries_lo;         /* expiries without an answer */
    int retries_hi;
    int timer_lost;         /* an expiry went unseen: timer checks off until the next restart */
    int owed;               /* an expiry passed whose frame has not been seen */
    int owed_walk;          /* a walk of a passed expiry may still be under way, up to */
    uint32_t owed_limit;
    uint64_t owed_since;
    uint64_t owed_lo;       /* earliest cycle of that expiry */
    int timing_doubt;       /* the timed segment may have been sent again */
    int alt;                /* timing read with an ACK and a commit in the other order: 1 none, 2 */
    uint32_t alt_end;
    uint64_t alt_start;
    uint64_t timing_ended;  /* last beat of the ACK that ended the last measurement */
    uint64_t rst_since;     /* a retry reset owes its RST from here */
    uint64_t parity_from;   /* a parity error made then may reset the session from here */
    int rx_parity;          /* its next m_rx packet carries a parity error */
    int walk;               /* retransmission walk in progress */
    int walk_fin;           /* a walk ended at the FIN, which it still sends again */
    uint32_t walk_next;
    uint32_t walk_end;
    uint32_t walk_sure;     /* segments below are surely within the walk's expiry's snd_nxt */
    int dup_acks;
    int fast_allowed;
    uint32_t fast_end;      /* end of the segment last taken as a fast retransmission */
    uint64_t fast_launch;
    int fast_expiry;        /* that frame may have begun the walk of an expiry, counted at most */
    uint64_t fast_grace;    /* an ACK advanced snd_una: a fast retransmission may be handed over until */
    uint64_t fast_at;       /* last beat of the third duplicate ACK that made one owed */
    uint32_t rtx_end;       /* end of the last data segment sent again */
    int walk_known;         /* the walk began with a frame known to start it */
    int saved;              /* estimates before a sample that the frame on m_mac may void */
    uint64_t saved_at;
    double saved_srtt_lo, saved_srtt_hi, saved_var_lo, saved_var_hi;
    int saved_rto_lo, saved_rto_hi, saved_have;
    int dropped;            /* a measurement Karn's rule dropped at a retransmission's end */
    uint32_t dropped_end;
    uint64_t dropped_start;
    uint64_t dropped_at;
    uint64_t fast_due;      /* a fast retransmission must have started by then */
    int syns;               /* SYNs sent in this incarnation */
    int time_wait;          /* TIME_WAIT timer running */
    uint64_t tw_lo;
    uint64_t tw_hi;

    /* COUNTERS */
    uint32_t segments_least;
    uint32_t segments_most;
    uint64_t recent[8];     /* last beats of the latest segments counted for certain */
    int recent_next;
} session_t;

typedef struct {
    int session;
    int spec;
    int stated;
    int tag;
    int spec_index;
    uint64_t first;
    uint64_t last;
    int beats;
    int actual;
    int keep_bad;
    int complete;
    uint8_t data[OE_MSG_MAX];

    int intake;             /* allowed intake results: outcome bits and ACCEPT */
    int incarnation;        /* of its session at intake */
    int length_at_last;     /* refused at the last beat, space held until then */
    int words;

    int has_frame;
    int skipped;            /* a later message's frame left first */
    uint64_t launch;
    uint64_t deadline_beat; /* T */
    uint64_t frame_end;
    int aborted;
    int frame_outcome;
    int parity;             /* its send buffer word fails parity when read */
    int stuck;              /* its descriptor failed parity: its words are never freed */
    uint64_t closed_by;     /* its session reached CLOSED before its frame was seen, or NEVER */
    uint32_t seq;

    int resolved;
    int outcome;
    uint64_t record_cycle;
    uint64_t acked_cycle;   /* first ACK covering the segment arrived */
    uint64_t maybe_acked;   /* first ACK that may have covered it, in a segment kept or not */
    uint64_t rtx_hold;      /* last beat of its latest resend */
} message_t;

typedef struct {
    int tag;
    int send;
    uint64_t cycle;
} verdict_t;

typedef struct {
    int session;
    int code;
    uint64_t earliest;
    uint64_t latest;
    int popped;
} event_t;

/* A frame on the host path */
typedef struct {
    int length;
    uint64_t first;         /* cycle of its first beat */
    uint64_t last;          /* cycle of its last beat */
    int doubtful;           /* kept or dropped for room in the host FIFO, not yet known */
    int started;            /* its first beat was taken on m_host */
    uint64_t done;          /* cycle its last beat was taken on m_host */
    uint8_t data[OE_FRAME_MAX + 16];
} host_frame_t;

typedef struct {
    int session;
    int length;
    int64_t held;           /* its segment's words in the receive buffer */
    uint8_t data[OE_FRAME_MAX];
} packet_t;

/* Receive buffer words of a segment that passed the room check, in arrival order */
typedef struct {
    int words;
    int certain;            /* kept for certain, not only perhaps */
    int delivered;          /* has a packet on m_rx */
    int beats;              /* of its packet */
    uint64_t arrived;       /* cycle of its last beat */
    uint64_t start;         /* cycle its packet's first beat was taken */
    uint64_t done;          /* cycle its packet's last beat was taken */
} held_t;

/* A checked frame of a session, taken in arrival order once its fate is known */
typedef struct {
    int session;
    uint64_t first;
    uint64_t cycle;
    int words;
    int doubtful;           /* kept or dropped for room, not yet known */
    sptr_oe_hdr_t hdr;
    int length;
    uint8_t payload[OE_FRAME_MAX];
} arrival_t;

static struct {
    int sess_aw;
    int sessions;
    int words;
    int descriptors;
    uint32_t seed;

    /* REGISTERS */
    uint64_t local_mac;
    uint32_t local_ip;
    int ttl;
    int dscp;
    int spec_delay;
    int ack_delay;
    int local_mss;
    int control;
    uint64_t control_cycle;
    int control_before;     /* CONTROL before its last write */
    int windows[SPTR_OE_WIN_COUNT];

    session_t session[OE_MAX_SESSIONS];

    message_t *messages;
    message_t *arriving;    /* message whose last beat is still to come */
    int message_capacity;
    int message_count;
    int record_next;
    int spec_count;
    int resolved_spec;

    verdict_t *verdicts;
    int verdict_capacity;
    int verdict_count;

    arrival_t *arrivals;
    int arrival_capacity;
    int arrival_head;
    int arrival_count;
    uint64_t rx_first;
    int rx_enabled;         /* receive enable at the frame's first beat */
    int rbuf_words;

    packet_t *packets;
    int packet_capacity;
    int packet_head;
    int packet_count;
    int rx_offset;
    int rx_beat;
    int rx_bad_byte;        /* first byte of the packet on m_rx that differs, or -1 */
    int rx_bad_value;

    held_t *held;
    int held_capacity;
    int held_first;         /* first entry not surely freed */
    int held_count;
    int64_t held_base;      /* entries dropped from the front */
    int64_t taking;         /* entry of the segment session control takes, plus one */

    uint8_t tx_frame[OE_FRAME_MAX + 16];
    int tx_length;
    uint64_t tx_offered_first;
    uint64_t tx_before_first;   /* first beat of the frame before */
    int tx_before_bytes;
    int tx_last_bytes;          /* of the last frame ended on m_mac */
    int tx_overflow;
    uint8_t other_frame[OE_FRAME_MAX + 16];
    int other_length;
    uint16_t ip_id[4];      /* by counting rule: bit 0 aborted frames count, bit 1 host frames */
    int id_rules;           /* rules still consistent with every frame seen */

    uint8_t rx_frame[OE_FRAME_MAX + 16];
    int rx_length;
    int rx_session;
    int rx_error;

    uint32_t counts[OUTCOMES];
    uint32_t session_counts[OE_MAX_SESSIONS][OUTCOMES];
    uint32_t retransmits[OE_MAX_SESSIONS];
    uint32_t drops_least[DROP_CAUSES];
    int room_doubt;         /* the segment being taken may have found no room */
    uint32_t drops_most[DROP_CAUSES];
    int error_count;
    char errors[ERRORS_KEPT][200];
    int verbose;

    sptr_oe_net_hook_t hook;
    void *hook_context;

    /* TIMER REGISTERS */
    int prescale;
    int rto_init;
    int rto_min;
    int rto_max;
    int retry_max;
    int time_wait;
    int mac_rate;
    int irq_enable;
    uint64_t tx_enabled_cycle;  /* transmit enable last set */
    uint64_t tx_busy_cycle;     /* last m_mac beat taken */
    uint64_t cycle;             /* of the latest call */
    uint32_t regs[0x50 / 4];    /* global registers as written */
    uint32_t regs_before[0x50 / 4];
    uint64_t regs_cycle[0x50 / 4];

    /* EVENTS */
    event_t *events;
    int event_capacity;
    int event_count;
    int event_first;        /* events before it are popped or lost */
    int event_loss;         /* more than the FIFO could have been waiting */
    uint32_t *floating;     /* PAIRING and PARITY events popped before the model raised them */
    int floating_capacity;
    int floating_count;

    /* HOST PATH */
    int host_words;
    host_frame_t *host_rx;  /* received frames whose fate is host, in arrival order */
    int host_rx_capacity;
    int host_rx_head;
    int host_rx_count;
    int host_rx_offset;
    uint8_t host_rx_bytes[OE_FRAME_MAX + 16];
    uint32_t host_rx_frames;
    host_frame_t *host_tx;  /* s_host frames waiting for m_mac */
    int host_tx_capacity;
    int host_tx_head;
    int host_tx_count;
    host_frame_t host_tx_arriving;
    int host_tx_overflow;
    int host_tx_taken;      /* s_host frames queued since reset */
    uint32_t host_tx_sent;
    uint32_t host_tx_dropped;
    host_frame_t *host_in;  /* frames for the host queued for s_mac */
    int host_in_capacity;
    int host_in_head;
    int host_in_count;
    int host_rx_parity;     /* m_host frames to end with tuser */
    int host_tx_parity;     /* s_host frames to end with a bad FCS */
    int host_rx_used;       /* the testbench reports m_host */
    int host_tx_used;       /* the testbench reports s_host */
} oe;

static int pending_for(int session);
static void settle_by_ack(int index, uint32_t ack, uint64_t launch);
static uint32_t rcv_nxt_reach(int index);
static void advance(uint64_t cycle);
static void raise_event(int session, int code, uint64_t earliest, uint64_t latest);
static void timer_reset(session_t *s);
static int maybe_reset(const session_t *s, uint64_t cycle);
static void host_frame_out(const uint8_t *frame, int length, int bad_fcs, uint64_t launch);

/* ERRORS AND RANDOM */

void oe_error(const char *format, ...)
{
    va_list args;
    char text[200];

    va_start(args, format);
    vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    if (oe.error_count < ERRORS_KEPT)
        memcpy(oe.errors[oe.error_count], text, sizeof(text));
    oe.error_count++;
    if (oe.verbose)
        printf("oe-model error: %s\n", text);
}

uint32_t oe_random(void)
{
    /* xorshift32, so that runs repeat from the seed on every host */
    uint32_t x = oe.seed;

    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    oe.seed = x;
    return x;
}

int oe_sessions(void) { return oe.sessions; }

int oe_engine_mss(void) { return oe.local_mss; }

void oe_engine_endpoint(int session, oe_endpoint_t *endpoint)
{
    endpoint->mac = oe.local_mac;
    endpoint->ip = oe.local_ip;
    endpoint->port = oe.session[session].local_port;
}

int sptr_oe_errors(void) { return oe.error_count; }

const char *sptr_oe_error(int index)
{
    if (index < 0 || index >= oe.error_count || index >= ERRORS_KEPT)
        return "";
    return oe.errors[index];
}

void sptr_oe_set_verbose(int on) { oe.verbose = on; }

void sptr_oe_set_net_hook(sptr_oe_net_hook_t hook, void *context)
{
    oe.hook = hook;
    oe.hook_context = context;
}

/* RESET AND REGISTERS */

static void free_session(session_t *s)
{
    free(s->history);
    free(s->stream);
    free(s->segments);
    free(s->delivered);
    free(s->acks_seen);
    free(s->held);
    memset(s, 0, sizeof(*s));
}

static void record(session_t *s, uint64_t cycle)
{
    GROW(s->history, s->history_capacity, s->history_count + 1);
    s->now.cycle = cycle;
    s->now.sure = 0;
    s->history[s->history_count++] = s->now;
}

/* A change made by a timer at some cycle from earliest to latest */
static void record_between(session_t *s, uint64_t earliest, uint64_t latest)
{
    uint64_t last = s->history_count ? s->history[s->history_count - 1].cycle : 0;

    record(s, earliest > last ? earliest : last);
    s->history[s->history_count - 1].sure = latest;
    s->now.sure = 0;
}

void sptr_oe_reset(int sess_aw, int sbuf_aw, int desc_aw, int seed)
{
    int i;

    for (i = 0; i < OE_MAX_SESSIONS; i++)
        free_session(&oe.session[i]);
    free(oe.messages);
    free(oe.verdicts);
    free(oe.packets);
    free(oe.held);
    free(oe.arrivals);
    free(oe.events);
    free(oe.floating);
    free(oe.host_rx);
    free(oe.host_tx);
    free(oe.host_in);
    memset(&oe, 0, sizeof(oe));

    oe.sess_aw = sess_aw < 0 ? 0 : sess_aw > 4 ? 4 : sess_aw;
    oe.sessions = 1 << oe.sess_aw;
    oe.words = 1 << sbuf_aw;
    oe.descriptors = 1 << desc_aw;
    oe.seed = (uint32_t)seed * 2654435761u + 1;
    if (!oe.seed)
        oe.seed = 1;
    oe.ttl = 64;
    oe.spec_delay = 32;
    oe.ack_delay = 480;
    oe.local_mss = 1460;
    oe.windows[SPTR_OE_WIN_CTL] = 8;
    oe.windows[SPTR_OE_WIN_RECLAIM] = oe.sessions + 8;
    oe.windows[SPTR_OE_WIN_COMMAND] = 8;
    oe.windows[SPTR_OE_WIN_READ_AHEAD] = -1;
    oe.windows[SPTR_OE_WIN_TIMER_LATE] = 1000;
    oe.rx_bad_byte = -1;
    oe.windows[SPTR_OE_WIN_RTT_SLACK] = 1;
    oe.rbuf_words = 1 << 10;
    oe.host_words = 1 << 8;
    oe.prescale = 479;
    oe.rto_init = 1000;
    oe.rto_min = 200;
    oe.rto_max = 60000;
    oe.retry_max = 8;
    oe.time_wait = 1000;
    oe.mac_rate = 10066;
    oe.regs[0x01C / 4] = 64;
    oe.regs[0x020 / 4] = 32;
    oe.regs[0x024 / 4] = 480;
    oe.regs[0x028 / 4] = 479;
    oe.regs[0x02C / 4] = 1000;
    oe.regs[0x030 / 4] = 200;
    oe.regs[0x034 / 4] = 60000;
    oe.regs[0x038 / 4] = 8;
    oe.regs[0x03C / 4] = 1000;
    oe.regs[0x040 / 4] = 10066;
    oe.regs[0x044 / 4] = 1460;
    memcpy(oe.regs_before, oe.regs, sizeof(oe.regs));
    oe.id_rules = 1 << 1;
    for (i = 0; i < OE_MAX_SESSIONS; i++) {
        oe.session[i].inflight = 0xFFFF;
        oe.session[i].closed_at = NEVER;
        timer_reset(&oe.session[i]);
        record(&oe.session[i], 0);
    }
    venue_reset(oe.sessions, oe.seed);
}

void sptr_oe_set_rx_buffer(int rbuf_aw)
{
    oe.rbuf_words = 1 << (rbuf_aw < 1 ? 1 : rbuf_aw > 20 ? 20 : rbuf_aw);
}

void sptr_oe_set_window(int which, int cycles)
{
    if (which >= 0 && which < SPTR_OE_WIN_COUNT)
        oe.windows[which] = cycles;
}

void sptr_oe_set_host_fifo(int host_aw)
{
    oe.host_words = 1 << (host_aw < 1 ? 1 : host_aw > 16 ? 16 : host_aw);
}

/* The session leaves for CLOSED: its timers stop, and a frame of a message still waiting may
   start only until the change has taken effect */
static void close_session(session_t *s)
{
    int index = (int)(s - oe.session), i;

    for (i = oe.record_next; i < oe.message_count; i++) {
        message_t *m = &oe.messages[i];

        if (m->session == index && !m->resolved && !m->has_frame && m->closed_by == NEVER)
            m->closed_by = oe.cycle;
    }
    s->closed_at = oe.cycle;
    s->timer = TM_OFF;
    s->time_wait = 0;
    s->walk = 0;
    s->walk_fin = 0;
    s->fast_allowed = 0;
    s->fast_due = NEVER;
    s->fast_at = NEVER;
    s->timing = 0;
    s->alt = 0;
    s->prev_owed = 0;
}

static void command(int index, session_t *s, uint32_t data, uint64_t cycle)
{
    int code = (int)(data & 3);
    uint64_t late = cycle + (uint64_t)oe.windows[SPTR_OE_WIN_COMMAND];

    if (code == 1 && s->now.state != S_CLOSED)
        s->open_pending = 1;
    if (code == 1 && s->now.state == S_CLOSED) {
        s->rst_old_seq = s->snd_nxt;
        s->open_pending = 0;
        s->now.state = S_SYN_SENT;
        s->now.snd_una = s->iss;
        s->now.snd_wnd = 0;
        s->now.closing = 0;
        s->now.by_fin = 0;
        s->fin_sent = 0;
        s->stream_length = 0;
        s->segment_count = 0;
        s->delivered_length = 0;
        s->incarnation++;
        s->open_cycle = cycle;
        s->rst_old_until = s->rst_owed ? late : 0;
        s->rst_owed = 0;
        s->rst_barred = 0;
        s->reset_closed = 0;
        s->syns = 0;
        s->last_message_end = 0;
        timer_reset(s);
        s->timer = TM_SYN;
        s->start_lo = cycle + 1;
        s->start_hi = NEVER;    /* set when the SYN frame is seen */
        record(s, cycle);
    } else if (code == 2 && s->now.state == S_SYN_SENT) {
        s->now.state = S_CLOSED;
        s->now.by_fin = 0;
        s->reset_closed = 1;
        close_session(s);
        raise_event(index, EV_CLOSED, cycle + 1, late + EVENT_LATENCY);
        record(s, cycle);
    } else if (code == 2 && s->now.state != S_CLOSED) {
        s->now.closing = 1;
        record(s, cycle);
    } else if (code == 3 && s->now.state != S_CLOSED) {
        s->rst_owed = s->now.state != S_SYN_SENT;
        s->rst_barred = s->now.state == S_SYN_SENT;
        s->rst_since = s->rst_owed ? late : NEVER;
        s->now.closing = 1;
        s->now.by_fin = 0;
        s->now.state = S_CLOSED;
        close_session(s);
        raise_event(index, EV_ABORTED, cycle + 1, late + EVENT_LATENCY);
        s->reset_closed = 1;
        record(s, cycle);
    }
}

void sptr_oe_reg_write(int address, uint32_t data, uint64_t cycle)
{
    advance(cycle);
    address &= 0xFFF;
    if (address < 0x50 && address >= 0x004 && address != 0x008 && address != 0x00C &&
        address != 0x048) {
        static const uint32_t masks[0x50 / 4] = {
            0, 3, 0, 0, 0xFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0x3FFF, 0xFF, 0xFFFF, 0xFFFF, 0xFFFF,
            0xFFFF, 0xFFFF, 0xF, 0xFFFF, 0xFFFF, 0xFFFF, 0, 1};

        oe.regs_before[address / 4] = oe.regs[address / 4];
        oe.regs[address / 4] = data & masks[address / 4];
        oe.regs_cycle[address / 4] = cycle;
    }
    if (address >= 0x400) {
        int index = (address - 0x400) >> 6;
        int offset = address & 0x3F;
        session_t *s;

        if (index >= oe.sessions)
            return;
        s = &oe.session[index];
        if (offset == 0x20) {
            command(index, s, data, cycle);
            return;
        }
        if (s->now.state != S_CLOSED)
            return;
        switch (offset) {
        case 0x00: s->send_enable = data & 1; break;
        case 0x04: s->remote_mac = (s->remote_mac & 0xFFFFFFFFull) | ((uint64_t)(data & 0xFFFF) << 32); break;
        case 0x08: s->remote_mac = (s->remote_mac & 0xFFFF00000000ull) | data; break;
        case 0x0C: s->remote_ip = data; break;
        case 0x10: s->local_port = (int)(data >> 16); s->remote_port = (int)(data & 0xFFFF); break;
        case 0x14: s->iss = data; break;
        case 0x18: s->rcv_wnd = (int)(data & 0xFFFF); break;
        case 0x1C: s->inflight = (int)(data & 0xFFFF); break;
        default: break;
        }
        return;
    }
    switch (address) {
    case 0x004:
        oe.control_before = oe.control;
        oe.control_cycle = cycle;
        oe.control = (int)(data & 3);
        if ((oe.control & 1) && !(oe.control_before & 1))
            oe.tx_enabled_cycle = cycle;
        break;
    case 0x028: oe.prescale = (int)(data & 0xFFFF); break;
    case 0x02C: oe.rto_init = (int)(data & 0xFFFF); break;
    case 0x030: oe.rto_min = (int)(data & 0xFFFF); break;
    case 0x034: oe.rto_max = (int)(data & 0xFFFF); break;
    case 0x038: oe.retry_max = (int)(data & 0xF); break;
    case 0x03C: oe.time_wait = (int)(data & 0xFFFF); break;
    case 0x040: oe.mac_rate = (int)(data & 0xFFFF); break;
    case 0x04C: oe.irq_enable = (int)(data & 1); break;
    case 0x010: oe.local_mac = (oe.local_mac & 0xFFFFFFFFull) | ((uint64_t)(data & 0xFFFF) << 32); break;
    case 0x014: oe.local_mac = (oe.local_mac & 0xFFFF00000000ull) | data; break;
    case 0x018: oe.local_ip = data; break;
    case 0x01C: oe.ttl = (int)(data & 0xFF); oe.dscp = (int)((data >> 8) & 0x3F); break;
    case 0x020: oe.spec_delay = (int)(data & 0xFF); break;
    case 0x024: oe.ack_delay = (int)(data & 0xFFFF); break;
    case 0x044: oe.local_mss = (int)(data & 0xFFFF); break;
    default: break;
    }
}

/* SNAPSHOTS */

/* Snapshots that may be in force at cycle: from the last certainly in force (event at least
   `window` cycles before) to the last possibly in force (event at least one cycle before). */
static void in_force(const session_t *s, uint64_t cycle, int window, int *first, int *last)
{
    int k = s->history_count - 1;

    while (k > 0 && s->history[k].cycle + 1 > cycle)
        k--;
    *last = k;
    while (k > 0 && (s->history[k].cycle + (uint64_t)window > cycle || s->history[k].sure > cycle))
        k--;
    *first = k;
}

static int accepting(const session_t *s, const snapshot_t *snap)
{
    return s->send_enable && !snap->closing &&
           (snap->state == S_ESTABLISHED || snap->state == S_CLOSE_WAIT);
}

static int window_fails(const session_t *s, const snapshot_t *snap, int length)
{
    uint32_t in_flight = s->snd_nxt - snap->snd_una;

    return (int64_t)in_flight + length > (int64_t)snap->snd_wnd ||
           (int64_t)in_flight + length > (int64_t)s->inflight || length > snap->peer_mss;
}

static uint64_t sat_add(uint64_t a, uint64_t b) { return a > NEVER - b ? NEVER : a + b; }

/* EVENTS */

static int floats(int code) { return code == EV_PAIRING || code == EV_PARITY; }

static void raise_event(int session, int code, uint64_t earliest, uint64_t latest)
{
    event_t *e;
    int i;

    GROW(oe.events, oe.event_capacity, oe.event_count + 1);
    e = &oe.events[oe.event_count++];
    e->session = session;
    e->code = code;
    e->earliest = earliest;
    e->latest = latest;
    e->popped = 0;
    for (i = 0; floats(code) && i < oe.floating_count; i++) {
        if (oe.floating[i] == (uint32_t)((session << 8) | code)) {
            oe.floating[i] = oe.floating[--oe.floating_count];
            e->popped = 1;
            break;
        }
    }
}

/* TIMERS */

static uint64_t tick(void) { return (uint64_t)oe.prescale + 1; }

static int retry_limit(void) { return oe.retry_max ? oe.retry_max : 1; }

static int clamp_rto(double ticks)
{
    double low = oe.rto_min < oe.rto_max ? oe.rto_min : oe.rto_max;

    if (ticks < low)
        return (int)low;
    if (ticks > oe.rto_max)
        return oe.rto_max;
    return (int)ticks;
}

static void timer_reset(session_t *s)
{
    s->timer = TM_OFF;
    s->rto_lo = s->rto_hi = oe.rto_init;
    s->have_srtt = 0;
    s->timing = 0;
    s->alt = 0;
    s->retries_lo = s->retries_hi = 0;
    s->timer_lost = 0;
    s->walk = 0;
    s->walk_fin = 0;
    s->dup_acks = 0;
    s->fast_allowed = 0;
    s->fast_due = NEVER;
    s->fast_at = NEVER;
    s->time_wait = 0;
    s->prev_lo = NEVER;
    s->prev_until = 0;
    s->prev_owed = 0;
    s->prev_sample_doubt = 0;
    s->resend_stopped = 0;
    s->owed = 0;
    s->timing_doubt = 0;
    s->rst_since = NEVER;
    s->parity_from = NEVER;
    s->rx_parity = 0;
}

/* The timer is examined once per tick at the latest 2^SESS_AW cycles after the tick, and a
   count of RTO ticks may span RTO - 1 to RTO + 1 whole ticks by the prescaler's phase and the
   count's start */
static uint64_t expiry_lo(const session_t *s)
{
    return sat_add(s->start_lo, (uint64_t)(s->rto_lo > 0 ? s->rto_lo - 1 : 0) * tick());
}

static uint64_t expiry_hi(const session_t *s)
{
    return sat_add(s->start_hi, (uint64_t)(s->rto_hi + 1) * tick() + (uint64_t)oe.sessions + 8);
}

/* An expiry that may have come, counted only at most: one more retry and a doubled RTO at the
   most, and a restart no later than the frame that shows it */
static void expiry_at_most(session_t *s, uint64_t hi, uint64_t launch)
{
    s->retries_hi++;
    s->rto_hi = s->rto_hi * 2 > oe.rto_max ? oe.rto_max : s->rto_hi * 2;
    if (launch < hi)
        hi = launch;
    if (hi > s->start_hi)
        s->start_hi = hi;
}

static void timer_start(session_t *s, int kind, uint64_t earliest, uint64_t latest)
{
    s->timer = kind;
    s->start_lo = earliest;
    s->start_hi = latest;
    s->timer_lost = 0;
}

static int maybe_reset(const session_t *s, uint64_t cycle)
{
    if (s->parity_from != NEVER && cycle >= s->parity_from && s->now.state != S_CLOSED)
        return 1;
    return (s->timer == TM_DATA || s->timer == TM_PROBE) &&
           (s->timer_lost || (s->retries_hi + 1 >= retry_limit() && cycle >= expiry_lo(s)));
}

/* A session reset by parity, shown at some cycle from earliest to latest */
static void parity_reset(int index, session_t *s, uint64_t earliest, uint64_t latest)
{
    if (s->now.state == S_CLOSED)
        return;
    s->rst_owed = s->now.state != S_SYN_SENT;
    s->rst_since = s->rst_owed ? latest : NEVER;
    s->now.state = S_CLOSED;
    s->now.by_fin = 0;
    s->now.closing = 1;
    s->reset_closed = 1;
    s->parity_from = NEVER;
    close_session(s);
    raise_event(index, EV_PARITY, earliest, NEVER);
    record_between(s, earliest, latest);
}

static const char *timer_name(int timer)
{
    return timer == TM_SYN ? "SYN" : timer == TM_PROBE ? "window probe" : "retransmission";
}

/* RFC 6298 section 2 on ranges: R is known only to a few ticks, and the engine's fixed point
   may round either way, which SPTR_OE_WIN_RTT_SLACK allows for. A sample in doubt (Karn's rule
   may have dropped it) leaves the estimates as the union of taking it and not. */
static void rtt_union(double *lo, double *hi, double other_lo, double other_hi)
{
    *lo = other_lo < *lo ? other_lo : *lo;
    *hi = other_hi > *hi ? other_hi : *hi;
}

/* The timed commit is known to lie between first and last, which differ when the order of an
   ACK and a commit left two frames that may be the timed one */
static void rtt_sample(session_t *s, uint64_t cycle, uint64_t first, uint64_t last, int doubt)
{
    double t = (double)tick();
    double elapsed_lo = (double)cycle + 1.0 - (double)(last + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]);
    double elapsed_hi = (double)(cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]) - (double)first +
                        (double)oe.sessions;
    double r_lo = elapsed_lo > 0 ? floor(elapsed_lo / t) : 0.0;
    double r_hi = ceil(elapsed_hi / t) + 1.0;
    double slack = oe.windows[SPTR_OE_WIN_RTT_SLACK];
    /* The engine may keep whole ticks and round every step down, so each lower bound loses up
       to one tick per step */
    double srtt_lo = r_lo, srtt_hi = r_hi, var_lo = r_lo / 2 - 1, var_hi = r_hi / 2;
    int rto_lo = s->rto_lo, rto_hi = s->rto_hi;

    if (s->have_srtt) {
        double d_lo = r_lo > s->srtt_hi ? r_lo - s->srtt_hi : s->srtt_lo > r_hi ? s->srtt_lo - r_hi : 0;
        double d_hi = fabs(s->srtt_hi - r_lo) > fabs(r_hi - s->srtt_lo) ? fabs(s->srtt_hi - r_lo)
                                                                        : fabs(r_hi - s->srtt_lo);
        double upd_var_lo = 0.75 * s->var_lo + 0.25 * d_lo - 1, upd_var_hi = 0.75 * s->var_hi + 0.25 * d_hi;
        double upd_srtt_lo = 0.875 * s->srtt_lo + 0.125 * r_lo - 1;
        double upd_srtt_hi = 0.875 * s->srtt_hi + 0.125 * r_hi;

        /* have_srtt 2: the first sample may not have been taken, so this may be the first */
        if (s->have_srtt == 1) {
            srtt_lo = upd_srtt_lo;
            srtt_hi = upd_srtt_hi;
            var_lo = upd_var_lo;
            var_hi = upd_var_hi;
        } else {
            rtt_union(&srtt_lo, &srtt_hi, upd_srtt_lo, upd_srtt_hi);
            rtt_union(&var_lo, &var_hi, upd_var_lo, upd_var_hi);
        }
    }
    if (doubt && s->have_srtt) {
        rtt_union(&srtt_lo, &srtt_hi, s->srtt_lo, s->srtt_hi);
        rtt_union(&var_lo, &var_hi, s->var_lo, s->var_hi);
    }
    s->have_srtt = doubt && !s->have_srtt ? 2 : s->have_srtt ? s->have_srtt : 1;
    s->srtt_lo = srtt_lo;
    s->srtt_hi = srtt_hi;
    s->var_lo = var_lo;
    s->var_hi = var_hi;
    if (var_lo < 0)
        var_lo = 0;
    if (srtt_lo < 0)
        srtt_lo = 0;
    s->rto_lo = clamp_rto(floor(srtt_lo + (4 * var_lo > 1 ? 4 * var_lo : 1)) - slack);
    s->rto_hi = clamp_rto(ceil(srtt_hi + (4 * var_hi > 1 ? 4 * var_hi : 1)) + slack);
    if (doubt) {
        s->rto_lo = rto_lo < s->rto_lo ? rto_lo : s->rto_lo;
        s->rto_hi = rto_hi > s->rto_hi ? rto_hi : s->rto_hi;
    }
}

static void double_rto(session_t *s)
{
    s->rto_lo = s->rto_lo * 2 > oe.rto_max ? oe.rto_max : s->rto_lo * 2;
    s->rto_hi = s->rto_hi * 2 > oe.rto_max ? oe.rto_max : s->rto_hi * 2;
}

/* A frame launched at cycle launch shows an expiry of the timer. The expiry that brings the
   count to RETRY_MAX sends the reset (reset 1), every other one sends again. */
static int expiry(int index, session_t *s, uint64_t launch, const char *what, int reset)
{
    uint64_t lo = expiry_lo(s), hi = expiry_hi(s);
    int limit = retry_limit(), before_ack = 0, stopped = s->resend_stopped;

    s->resend_stopped = 0;
    if (s->timer_lost) {
        s->retries_lo = 0;
        s->retries_hi = limit;
        double_rto(s);
        timer_start(s, s->timer, launch > (uint64_t)oe.sessions + 8 ? launch - (uint64_t)oe.sessions - 8 : 0,
                    launch);
        s->timer_lost = 1;
        return 1;
    }
    if (s->owed && !reset) {
        /* The frame of an expiry already counted; a later expiry may have come too */
        s->owed = 0;
        s->timing = 0;
        s->alt = 0;
        s->timing_doubt = 0;
        if (launch >= lo) {
            s->retries_hi++;
            s->rto_hi = s->rto_hi * 2 > oe.rto_max ? oe.rto_max : s->rto_hi * 2;
            s->start_hi = hi < launch ? hi : launch;
        }
        return 1;
    }
    if (s->prev_owed && !reset) {
        /* The walk of an expiry already counted, which an ACK overtook. The timer that the ACK
           restarted or stopped may have expired again before, so that expiry stays possible. */
        s->prev_owed = 0;
        s->timing = 0;
        s->alt = 0;
        s->timing_doubt = 0;
        if (s->timer == TM_DATA && launch >= lo)
            expiry_at_most(s, hi, launch);
        return 1;
    }
    if (launch < lo || stopped) {
        /* The timer may have expired just before an ACK restarted or stopped it. A resend while
           the ACK has stopped it shows that it did, however late the resend leaves. */
        if (s->prev_lo != NEVER && launch >= s->prev_lo && s->prev_lo <= s->prev_until) {
            before_ack = 1;
        } else if (launch < lo) {
            oe_error("session %d: %s launched at %llu, before its %s timer could expire at %llu "
                     "(RTO %d to %d ticks)", index, what, (unsigned long long)launch,
                     timer_name(s->timer), (unsigned long long)lo, s->rto_lo, s->rto_hi);
            return 0;
        }
    }
    if (reset && !(s->retries_lo + 1 <= limit && limit <= s->retries_hi + 1))
        oe_error("session %d: reset on expiry %d, RETRY_MAX %d", index, s->retries_lo + 1,
                 oe.retry_max);
    if (!reset && s->retries_lo + 1 >= limit)
        oe_error("session %d: %s on expiry %d, where RETRY_MAX %d asks for %s", index, what,
                 s->retries_lo + 1, oe.retry_max,
                 s->timer == TM_SYN ? "OPEN_FAILED and no SYN" : "an RST");
    /* An expiry just before an ACK that gave a sample: the sample sets RTO after the doubling.
       Where the sample may not have been taken, the doubled RTO from before the ACK stays. */
    if (before_ack && s->prev_sampled) {
        if (s->prev_sample_doubt) {
            int doubled = s->saved_rto_hi * 2 > oe.rto_max ? oe.rto_max : s->saved_rto_hi * 2;

            s->rto_hi = doubled > s->rto_hi ? doubled : s->rto_hi;
        }
    } else {
        double_rto(s);
    }
    s->prev_lo = NEVER;
    s->owed = 0;
    if (before_ack) {
        s->retries_lo = 0;
        s->retries_hi = s->retries_hi + 1;
        return 1;
    }
    s->retries_lo++;
    s->retries_hi++;
    timer_start(s, s->timer, lo, hi < launch ? hi : launch);
    return 1;
}

/* A message frame or the FIN committed at T */
static void timer_on_commit(session_t *s, uint64_t t, uint32_t end, int timed)
{
    /* A frame launched before an abort or reset may still commit */
    if (s->now.state == S_CLOSED)
        return;
    if (s->timer != TM_DATA)
        timer_start(s, TM_DATA, t, t + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]);
    if (timed && !s->timing) {
        s->timing = 1;
        s->timed_end = end;
        s->timed_start = t;
        /* The ACK that ended the last measurement takes effect by its t + 8 and this commit from
           T + 1, so it may come first and find the measurement still on: then the next commit
           is the timed one */
        s->alt = s->timing_ended && t < s->timing_ended + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] ? 1 : 0;
    } else if (timed && s->alt == 1) {
        s->alt = 2;
        s->alt_end = end;
        s->alt_start = t;
    }
}

/* An ACK at t that ended every measurement, with a commit at T from t - 7 on processed before
   it: the engine may have taken the ACK first and timed that commit */
static void timed_by_order(session_t *s, uint32_t ack, uint64_t t, uint64_t ended_start)
{
    int k, found = -1;

    for (k = s->segment_count - 1; k >= 0; k--) {
        const message_t *c = &oe.messages[s->segments[k].message];

        if (c->deadline_beat + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] <= t || c->deadline_beat <= ended_start)
            break;
        found = k;
    }
    if (found < 0 || SEQ_LE(s->segments[found].seq + (uint32_t)s->segments[found].length, ack))
        return;
    s->timing = 1;
    s->timed_end = s->segments[found].seq + (uint32_t)s->segments[found].length;
    s->timed_start = oe.messages[s->segments[found].message].deadline_beat;
    s->timing_doubt = 0;
    s->alt = 1;
}

/* The probe timer runs while the window is zero with nothing in flight */
static void probe_timer(session_t *s, uint64_t cycle)
{
    int zero = s->now.snd_wnd == 0 && s->now.snd_una == s->snd_nxt &&
               (s->now.state == S_ESTABLISHED || s->now.state == S_CLOSE_WAIT);

    if (zero && s->timer != TM_PROBE)
        timer_start(s, TM_PROBE, cycle + 1, cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]);
    else if (!zero && s->timer == TM_PROBE)
        s->timer = TM_OFF;
}

/* An acceptable ACK that advanced snd_una at cycle */
static void timer_on_ack(session_t *s, uint32_t ack, uint64_t cycle)
{
    uint64_t late = cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL];
    int primary = s->timing && SEQ_LE(s->timed_end, ack);
    int other = s->alt == 2 && SEQ_LE(s->alt_end, ack);
    int kept = s->timer == TM_DATA && !s->timer_lost && s->prev_lo != NEVER &&
               s->prev_lo <= s->prev_until;

    if (s->timer == TM_DATA && !s->timer_lost) {
        if (s->owed) {
            s->prev_owed = 1;
            s->prev_owed_since = cycle;
        }
        /* An expiry that may have come before an earlier ACK took effect keeps its record,
           because its walk can still be handed over before this ACK counts */
        if (kept) {
            if (!s->prev_kept)
                s->prev_kept = cycle;
        } else {
            s->prev_lo = expiry_lo(s);
            s->prev_until = oe.room_doubt ? NEVER : late;
            s->prev_kept = 0;
        }
    }
    s->owed = 0;
    if (!kept) {
        s->prev_sampled = 0;
        s->prev_sample_doubt = 0;
    }
    if (primary || other) {
        uint64_t first = primary ? s->timed_start : s->alt_start;
        uint64_t last = other ? s->alt_start : s->timed_start;
        uint64_t ended = s->timed_start;
        /* A reading of the order in which the measurement runs on gives no sample */
        int none = s->timing_doubt || oe.room_doubt || !primary || s->alt == 1 || (s->alt == 2 && !other);

        if (first > last) {
            uint64_t swap = first;
            first = last;
            last = swap;
        }
        s->prev_sampled = 1;
        s->prev_sample_doubt = none;
        /* A frame still on m_mac may be a retransmission that Karn's rule counts before this
           ACK, and an expiry whose walk has not left may or may not have dropped the
           measurement */
        /* A retransmission of the session on m_mac or about to start may void the sample, which
           its last beat will show */
        {
            s->saved = 1;
            s->saved_at = cycle;
            s->saved_srtt_lo = s->srtt_lo;
            s->saved_srtt_hi = s->srtt_hi;
            s->saved_var_lo = s->var_lo;
            s->saved_var_hi = s->var_hi;
            s->saved_rto_lo = s->rto_lo;
            s->saved_rto_hi = s->rto_hi;
            s->saved_have = s->have_srtt;
        }
        rtt_sample(s, cycle, first, last, none);
        if (primary && s->alt == 2 && !other) {
            s->timed_end = s->alt_end;
            s->timed_start = s->alt_start;
            s->timing_doubt = 0;
            s->alt = 1;
        } else if (primary) {
            s->timing = 0;
            s->timing_doubt = 0;
            s->alt = 0;
            s->timing_ended = cycle;
            timed_by_order(s, ack, cycle, ended);
        } else {
            s->alt = 1;
        }
    } else if (s->dropped && SEQ_LE(s->dropped_end, ack) && cycle < s->dropped_at) {
        rtt_sample(s, cycle, s->dropped_start, s->dropped_start, 1);
    }
    if (s->dropped && SEQ_LE(s->dropped_end, ack))
        s->dropped = 0;
    if (s->now.snd_una != s->snd_nxt)
        timer_start(s, TM_DATA, cycle + 1, late);
    else if (s->timer == TM_DATA)
        s->timer = TM_OFF;
    s->dup_acks = 0;
    if (s->fast_allowed) {
        s->fast_allowed = 1;
        s->fast_grace = late;
    }
    s->fast_due = NEVER;
}

static void enter_time_wait(session_t *s, uint64_t cycle)
{
    uint64_t t = tick();

    s->time_wait = 1;
    s->tw_lo = cycle + 1 + (uint64_t)(oe.time_wait > 0 ? oe.time_wait - 1 : 0) * t;
    s->tw_hi = cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] + (uint64_t)(oe.time_wait + 1) * t +
               (uint64_t)oe.sessions + 8;
}

/* A change made by a timer, applied once its latest cycle has passed or a port showed it */
static void timer_close(int index, session_t *s, int code, uint64_t earliest, uint64_t latest)
{
    s->now.state = S_CLOSED;
    s->now.by_fin = code == EV_CLOSED;
    s->reset_closed = code != EV_CLOSED;
    close_session(s);
    raise_event(index, code, earliest, latest + EVENT_LATENCY);
    record_between(s, earliest, latest);
}

/* Timers whose latest cycle has passed: the change they make is applied, and a frame they must
   send that has not started is reported. Other frames may hold a due frame back for as long as
   they keep the wire busy, so the frame is demanded only once m_mac has been idle for the late
   window after the expiry. */
static void advance(uint64_t cycle)
{
    if (cycle > oe.cycle)
        oe.cycle = cycle;
    uint64_t late_window = (uint64_t)oe.windows[SPTR_OE_WIN_TIMER_LATE];
    uint64_t quiet = oe.tx_enabled_cycle > oe.tx_busy_cycle ? oe.tx_enabled_cycle : oe.tx_busy_cycle;
    int i;

    for (i = 0; i < oe.sessions; i++) {
        session_t *s = &oe.session[i];

        if (s->time_wait && cycle > s->tw_hi && s->now.state == S_TIME_WAIT)
            timer_close(i, s, EV_CLOSED, s->tw_lo, s->tw_hi);
        /* Expiries certain by now, seen on m_mac or not. A segment still waiting to be judged
           may stop or restart the timer, so nothing is decided while one does. */
        if (pending_for(i))
            continue;
        while (s->timer != TM_OFF && !s->timer_lost && s->start_hi != NEVER && cycle > expiry_hi(s)) {
            uint64_t lo = expiry_lo(s), hi = expiry_hi(s);

            if (s->retries_lo + 1 >= retry_limit()) {
                if (s->timer == TM_SYN) {
                    timer_close(i, s, EV_OPEN_FAILED, lo, hi);
                } else {
                    timer_close(i, s, EV_RETRY_RESET, lo, hi);
                    s->rst_owed = 1;
                    s->rst_since = hi;
                }
                break;
            }
            s->retries_lo++;
            s->retries_hi++;
            double_rto(s);
            s->start_lo = lo;
            s->start_hi = hi;
            if (!s->owed) {
                s->owed_since = hi;
                s->owed_lo = lo;
            }
            s->owed = 1;
            s->owed_walk = 1;
            s->owed_limit = s->snd_nxt - (uint32_t)s->fin_sent;
            /* The specification drops the measurement only when the walk sends; the model
               still allows a drop at the expiry, as an engine that knows the walk will send */
            s->timing_doubt = s->timing;
            s->prev_lo = NEVER;
        }
        if (s->owed && cycle > sat_add(s->owed_since > quiet ? s->owed_since : quiet, late_window) &&
            (oe.control & 1)) {
            oe_error("session %d: no %s by cycle %llu, its timer expired by %llu (RTO now %d to %d "
                     "ticks, expiry %d)", i,
                     s->timer == TM_SYN ? "SYN again" : s->timer == TM_PROBE ? "window probe"
                     : "retransmission", (unsigned long long)cycle, (unsigned long long)s->owed_since,
                     s->rto_lo, s->rto_hi, s->retries_lo);
            s->owed = 0;
            s->timer_lost = 1;
        }
        /* A walk that an ACK overtook may find everything acknowledged and send nothing */
        if (s->prev_owed && cycle > sat_add(s->prev_owed_since > quiet ? s->prev_owed_since : quiet, late_window))
            s->prev_owed = 0;
        if (s->prev_kept && cycle > sat_add(s->prev_kept > quiet ? s->prev_kept : quiet, late_window)) {
            s->prev_lo = NEVER;
            s->prev_kept = 0;
        }
        if (s->rst_owed && s->rst_since != NEVER &&
            cycle > sat_add(s->rst_since > quiet ? s->rst_since : quiet, late_window) && (oe.control & 1)) {
            oe_error("session %d: no RST by cycle %llu after the retries ran out by %llu", i,
                     (unsigned long long)cycle, (unsigned long long)s->rst_since);
            s->rst_since = NEVER;
        }
        if (s->fast_due != NEVER && cycle > sat_add(s->fast_due > quiet ? s->fast_due : quiet, late_window) &&
            (oe.control & 1)) {
            oe_error("session %d: no fast retransmission after the third duplicate ACK at %llu", i,
                     (unsigned long long)s->fast_due);
            s->fast_due = NEVER;
        }
    }
}

/* BUFFER SPACE */

/* Earliest and latest cycle from which a message's space is free, before ring order; returns 1
   for a message that leaves the ring without the reclaimer (refused, tail rolled back) */
static int free_bounds(const message_t *m, uint64_t *early, uint64_t *late)
{
    *early = NEVER;
    *late = NEVER;
    if (m->length_at_last) {
        *early = m->last + 1;
        *late = m->last + 1;
        return 1;
    }
    if (!(m->intake & ACCEPT) || (m->resolved && m->outcome >= STATE && m->outcome <= SPACE)) {
        *early = m->first;
        *late = m->first;
        return 1;
    }
    if (m->stuck)
        return 0;
    /* A closed session gives its sent messages' space back acknowledged or not, and a message
       of an earlier incarnation once it is resolved, even when that is after the open */
    if (m->has_frame && !m->aborted && m->acked_cycle == NEVER &&
        oe.session[m->session].closed_at != NEVER &&
        (oe.session[m->session].incarnation != m->incarnation ||
         oe.session[m->session].now.state == S_CLOSED)) {
        uint64_t closed =
            oe.session[m->session].closed_at + (uint64_t)oe.windows[SPTR_OE_WIN_COMMAND];

        *early = oe.session[m->session].closed_at + 1;
        *late = (closed > m->deadline_beat ? closed : m->deadline_beat) + 1;
        return 0;
    }
    if (m->has_frame && m->aborted) {
        *early = m->deadline_beat + 1;
        *late = m->frame_end + 1;
    } else if (m->has_frame) {
        if (m->maybe_acked != NEVER)
            *early = m->maybe_acked + 1;
        if (m->acked_cycle != NEVER)
            *late = m->acked_cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL];
        /* Acknowledged while it was being resent: freeable once the resend's last beat has been
           offered */
        if (m->rtx_hold && m->maybe_acked != NEVER && m->maybe_acked <= m->rtx_hold) {
            if (*early < m->rtx_hold)
                *early = m->rtx_hold;
            if (*late < m->rtx_hold + 1)
                *late = m->rtx_hold + 1;
        }
    } else if (m->skipped || m->resolved) {
        *early = m->first + 1;
        *late = m->resolved ? m->record_cycle + 1 : NEVER;
    } else if (m->complete) {
        /* It may have resolved without a frame, which its record shows only when m_sts takes it */
        *early = m->last + 1;
    }
    return 0;
}

/* A sent segment acknowledged at t stays held until the last beat of a resend handed over by
   t + 8. Such a resend not seen yet on m_mac starts after a frame whose first beat was offered
   by t + 11; the hand-over may be a frame earlier. */
static int resend_unseen(const session_t *s, const message_t *m, uint64_t cycle)
{
    uint64_t t = m->acked_cycle != NEVER ? m->acked_cycle : m->maybe_acked;
    uint64_t before = oe.tx_length > 0 ? oe.tx_before_first : oe.tx_offered_first;
    int cause = s->walk || s->owed || s->prev_owed || s->fast_allowed > 0 || s->timer_lost ||
                (s->prev_lo != NEVER && s->prev_lo <= s->prev_until) ||
                (s->timer == TM_DATA && expiry_lo(s) <= cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]);

    if (!m->has_frame || m->aborted || t == NEVER || t > cycle || !cause)
        return 0;
    return before <= t + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] + 3;
}

/* Words and descriptors held at cycle, at most and at least. At most: space is freed in ring
   order, one descriptor per reclaim step after the one before it. At least: each message's
   space as early as it can be freed, ring order ignored, and a message whose intake was
   uncertain not counted. */
static void held_at(session_t *s, uint64_t cycle, int *words_max, int *words_min, int *desc_max,
                    int *desc_min)
{
    uint64_t step = (uint64_t)oe.windows[SPTR_OE_WIN_RECLAIM];
    uint64_t chain = s->held_chain;
    int i;

    *words_max = *words_min = *desc_max = *desc_min = 0;
    for (i = s->held_first; i < s->held_count; i++) {
        message_t *m = &oe.messages[s->held[i]];
        uint64_t early, late;

        if (free_bounds(m, &early, &late)) {
            if (late > cycle) {
                *words_max += m->words;
                *desc_max += 1;
            }
            continue;
        }
        if (resend_unseen(s, m, cycle))
            late = NEVER;
        chain = sat_add(late > chain ? late : chain, step);
        if (chain > cycle) {
            *words_max += m->words;
            *desc_max += 1;
        }
        if (early > cycle && m->intake == ACCEPT) {
            *words_min += m->words;
            *desc_min += 1;
        }
    }

    /* A prefix free for good leaves the list, and the chain of ring order goes on from it */
    chain = s->held_chain;
    while (s->held_first < s->held_count) {
        message_t *m = &oe.messages[s->held[s->held_first]];
        uint64_t early, late;

        if (free_bounds(m, &early, &late)) {
            if (late > cycle)
                break;
            s->held_first++;
            continue;
        }
        if (resend_unseen(s, m, cycle))
            break;
        chain = sat_add(late > chain ? late : chain, step);
        if (chain > cycle)
            break;
        s->held_chain = chain;
        s->held_first++;
    }
}

/* MESSAGES */

static void intake(message_t *m)
{
    session_t *s = &oe.session[m->session];
    int window = oe.windows[SPTR_OE_WIN_CTL] > oe.windows[SPTR_OE_WIN_COMMAND]
                     ? oe.windows[SPTR_OE_WIN_CTL]
                     : oe.windows[SPTR_OE_WIN_COMMAND];
    int first, last, k, open = 0, shut = 0;
    int words_max, words_min, desc_max, desc_min;

    in_force(s, m->first, window, &first, &last);
    for (k = first; k <= last; k++) {
        if (accepting(s, &s->history[k]))
            open = 1;
        else
            shut = 1;
    }
    if (pending_for(m->session)) {
        open = 1;
        shut = 1;
    }
    if (maybe_reset(s, m->first))
        shut = 1;
    m->intake = shut ? BIT(STATE) : 0;
    if (!open)
        return;
    if (m->stated == 0 || m->stated > OE_MSG_MAX) {
        m->intake |= BIT(LENGTH);
        return;
    }

    m->words = (m->stated + WORD_BYTES - 1) / WORD_BYTES;
    held_at(s, m->first, &words_max, &words_min, &desc_max, &desc_min);
    if (pending_for(m->session))
        words_min = desc_min = 0;
    if (words_min + m->words > oe.words || desc_min >= oe.descriptors) {
        m->intake |= BIT(SPACE);
        return;
    }
    if (words_max + m->words > oe.words || desc_max >= oe.descriptors)
        m->intake |= BIT(SPACE);
    m->intake |= ACCEPT;
    GROW(s->held, s->held_capacity, s->held_count + 1);
    s->held[s->held_count++] = (int)(m - oe.messages);
}

void sptr_oe_app_beat(uint64_t data, int keep, int last, uint32_t tuser, uint64_t cycle)
{
    message_t *m;
    int i, count = 0;

    advance(cycle);
    if (!oe.arriving) {
        GROW(oe.messages, oe.message_capacity, oe.message_count + 1);
        m = &oe.messages[oe.message_count++];
        memset(m, 0, sizeof(*m));
        m->tag = (int)(tuser & 0xFFFF);
        m->stated = (int)((tuser >> 16) & 0x3FF);
        m->spec = (int)((tuser >> 26) & 1);
        m->session = (int)((tuser >> 28) & (uint32_t)(oe.sessions - 1));
        m->first = cycle;
        m->spec_index = m->spec ? oe.spec_count++ : -1;
        m->acked_cycle = NEVER;
        m->maybe_acked = NEVER;
        m->closed_by = NEVER;
        m->outcome = -1;
        m->frame_outcome = -1;
        m->intake = ACCEPT;
        m->incarnation = oe.session[m->session].incarnation;
        oe.arriving = m;
        intake(m);
    }
    m = oe.arriving;

    keep &= 0xFF;
    while (count < 8 && (keep >> count) & 1)
        count++;
    if (!last && keep != 0xFF)
        m->keep_bad = 1;
    if (last && (keep == 0 || (keep >> count) != 0))
        m->keep_bad = 1;
    for (i = 0; i < count; i++) {
        if (m->actual + i < OE_MSG_MAX)
            m->data[m->actual + i] = (uint8_t)(data >> (8 * i));
    }
    m->actual += count;
    m->beats++;
    if (!last)
        return;

    m->last = cycle;
    m->complete = 1;
    oe.arriving = NULL;
    if ((m->intake & ACCEPT) && (m->keep_bad || m->actual != m->stated)) {
        m->intake = (m->intake & ~ACCEPT) | BIT(LENGTH);
        m->length_at_last = 1;
    }
}

void sptr_oe_vrd(uint32_t data, uint64_t cycle)
{
    verdict_t *v;

    GROW(oe.verdicts, oe.verdict_capacity, oe.verdict_count + 1);
    v = &oe.verdicts[oe.verdict_count++];
    v->tag = (int)(data & 0xFFFF);
    v->send = (int)((data >> 16) & 1);
    v->cycle = cycle;
}

static const verdict_t *verdict_of(const message_t *m)
{
    if (m->spec_index < 0 || m->spec_index >= oe.verdict_count)
        return NULL;
    return &oe.verdicts[m->spec_index];
}

/* FRAMES FROM THE ENGINE */

static int find_session(const sptr_oe_hdr_t *hdr)
{
    int i;

    for (i = 0; i < oe.sessions; i++) {
        session_t *s = &oe.session[i];

        if (hdr->src_ip == oe.local_ip && hdr->src_port == s->local_port &&
            hdr->dst_ip == s->remote_ip && hdr->dst_port == s->remote_port)
            return i;
    }
    return -1;
}

/* Four counting rules are kept (bit 0 aborted frames advance the counter, bit 1 host frames
   do), so that another rule can be allowed by widening id_rules; the specification's is 1. */
static void check_ip_id(int index, uint16_t id)
{
    int rule, left = 0;

    for (rule = 0; rule < 4; rule++)
        if (((oe.id_rules >> rule) & 1) && oe.ip_id[rule] == id)
            left |= 1 << rule;
    if (!left) {
        for (rule = 0; rule < 3 && !((oe.id_rules >> rule) & 1); rule++)
            ;
        oe_error("session %d: IP identification %u, expected %u", index, id, oe.ip_id[rule]);
        left = 1 << 1;
    }
    oe.id_rules = left;
    for (rule = 0; rule < 4; rule++)
        oe.ip_id[rule] = (uint16_t)(id + 1);
}

/* After an aborted frame the rules that do not count it are back at its own value; a host
   frame keeps its own identification and advances only the rules that count it */
static void count_ip_id(int aborted, int host)
{
    int rule;

    for (rule = 0; rule < 4; rule++) {
        if (aborted && !(rule & 1))
            oe.ip_id[rule]--;
        if (host && (rule & 2))
            oe.ip_id[rule]++;
    }
}

static void check_header(int index, const sptr_oe_hdr_t *hdr, int syn, uint64_t launch)
{
    session_t *s = &oe.session[index];
    int first, last, k, ack_ok = 0;

    if (hdr->dst_mac != s->remote_mac || hdr->src_mac != oe.local_mac)
        oe_error("session %d: frame MAC addresses %012llx from %012llx", index,
                 (unsigned long long)hdr->dst_mac, (unsigned long long)hdr->src_mac);
    if (hdr->tos != (oe.dscp << 2) || hdr->ip_frag != 0x4000 || hdr->ttl != oe.ttl)
        oe_error("session %d: IP fields tos %02x flags %04x ttl %d", index, hdr->tos,
                 hdr->ip_frag, hdr->ttl);
    check_ip_id(index, hdr->ip_id);
    if (hdr->window != s->rcv_wnd || hdr->urgent != 0)
        oe_error("session %d: window %u urgent %u, expected window %d", index, hdr->window,
                 hdr->urgent, s->rcv_wnd);
    if (syn) {
        if (hdr->ack != 0 || hdr->data_offset != 6 || hdr->mss != oe.local_mss)
            oe_error("session %d: SYN with ACK %u, offset %d, MSS %d", index, hdr->ack,
                     hdr->data_offset, hdr->mss);
        return;
    }
    if (hdr->data_offset != 5)
        oe_error("session %d: data offset %d", index, hdr->data_offset);
    settle_by_ack(index, hdr->ack, launch);
    if (pending_for(index)) {
        GROW(s->acks_seen, s->acks_seen_capacity, s->acks_seen_count + 1);
        s->acks_seen[s->acks_seen_count].launch = launch;
        s->acks_seen[s->acks_seen_count].ack = hdr->ack;
        s->acks_seen_count++;
    } else {
        s->acks_seen_count = 0;
    }
    in_force(s, launch, RCV_NXT_LATENCY, &first, &last);
    for (k = first; k <= last; k++)
        if (hdr->ack == s->history[k].rcv_nxt)
            ack_ok = 1;
    if (pending_for(index) && SEQ_LE(s->history[first].rcv_nxt, hdr->ack) &&
        SEQ_LE(hdr->ack, rcv_nxt_reach(index)))
        ack_ok = 1;
    if (!ack_ok)
        oe_error("session %d: ACK number %u at cycle %llu, rcv_nxt %u to %u", index, hdr->ack,
                 (unsigned long long)launch, s->history[first].rcv_nxt, s->history[last].rcv_nxt);
}

static void commit(session_t *s, message_t *m)
{
    GROW(s->stream, s->stream_capacity, s->stream_length + m->actual);
    GROW(s->segments, s->segment_capacity, s->segment_count + 1);
    memcpy(s->stream + s->stream_length, m->data, (size_t)m->actual);
    s->segments[s->segment_count].seq = s->snd_nxt;
    s->segments[s->segment_count].offset = s->stream_length;
    s->segments[s->segment_count].length = m->actual;
    s->segments[s->segment_count].parity = 0;
    s->segments[s->segment_count].message = (int)(m - oe.messages);
    s->segment_count++;
    s->stream_length += m->actual;
    m->seq = s->snd_nxt;
    s->snd_nxt_before = s->snd_nxt;
    s->snd_nxt_changed = m->deadline_beat;
    s->snd_nxt += (uint32_t)m->actual;
    timer_on_commit(s, m->deadline_beat, s->snd_nxt, 1);
}

/* A message taken before the session's latest open whose frame may still be on the wire */
static int earlier_waiting(int index, const uint8_t *payload, int length)
{
    int i;

    for (i = oe.record_next; i < oe.message_count; i++) {
        const message_t *c = &oe.messages[i];

        if (c->resolved || c->has_frame || c->skipped || !c->complete || !(c->intake & ACCEPT))
            continue;
        if (c->session == index && c->incarnation != oe.session[index].incarnation &&
            c->actual == length && !memcmp(c->data, payload, (size_t)length))
            return 1;
    }
    return 0;
}

static int message_frame(int index, const sptr_oe_hdr_t *hdr, const uint8_t *payload, int length,
                         int bad_fcs, uint64_t launch, uint64_t offered_last, uint64_t cycle)
{
    session_t *s = &oe.session[index];
    message_t *m = NULL;
    const verdict_t *v;
    int i, first, last, k, fits = 0, commits, earlier;

    for (i = oe.record_next; i < oe.message_count; i++) {
        message_t *c = &oe.messages[i];

        if (c->resolved || c->has_frame || c->skipped || !c->complete || !(c->intake & ACCEPT))
            continue;
        if (c->session == index && c->actual == length && !memcmp(c->data, payload, (size_t)length)) {
            m = c;
            break;
        }
    }
    if (!m) {
        oe_error("session %d: frame at %u of %d bytes matches no queued message", index, hdr->seq,
                 length);
        return SPTR_OE_TX_ERROR;
    }
    for (i = oe.record_next; i < (int)(m - oe.messages); i++) {
        message_t *c = &oe.messages[i];

        if (!c->resolved && !c->has_frame && (c->intake & ACCEPT))
            c->skipped = 1;
    }
    /* A frame that started before the open belongs to the incarnation before it: it is
       judged by that incarnation's sequence numbers and state and is not committed to the new
       stream */
    earlier = m->incarnation != s->incarnation;
    m->has_frame = 1;
    m->intake = ACCEPT;
    m->launch = launch;
    m->deadline_beat = offered_last;
    m->frame_end = cycle;
    m->aborted = bad_fcs;

    /* Launch rules */
    v = verdict_of(m);
    if (launch < m->last + PLAIN_LATENCY)
        oe_error("message %d: frame offered at %llu, before its complete cycle %llu",
                 (int)(m - oe.messages), (unsigned long long)launch,
                 (unsigned long long)(m->last + PLAIN_LATENCY));
    if (m->spec) {
        uint64_t earliest = m->first + (uint64_t)oe.spec_delay;

        /* A send verdict known at the head lets the message leave like a plain one */
        if (v && v->cycle < launch && v->send && v->tag == m->tag && v->cycle + 3 < earliest)
            earliest = v->cycle + 3;
        if (launch < earliest)
            oe_error("message %d: speculative frame offered at %llu, before %llu",
                     (int)(m - oe.messages), (unsigned long long)launch,
                     (unsigned long long)earliest);
    }
    if (s->last_message_end && launch < s->last_message_end + 3)
        oe_error("message %d: frame offered at %llu, before T + 3 of the session's frame before",
                 (int)(m - oe.messages), (unsigned long long)launch);
    if (!earlier)
        s->last_message_end = offered_last;
    in_force(s, launch, oe.windows[SPTR_OE_WIN_CTL], &first, &last);
    /* A close requested after intake does not stop the launch, only the state does. The
       window of an earlier incarnation is not kept, so only its state is judged. */
    for (k = first; k <= last; k++) {
        const snapshot_t *snap = &s->history[k];

        if ((snap->state == S_ESTABLISHED || snap->state == S_CLOSE_WAIT) &&
            (earlier || !window_fails(s, snap, length)))
            fits = 1;
    }
    if (!fits && !pending_for(index))
        oe_error("message %d: launched at %llu outside the window, in-flight cap or MSS",
                 (int)(m - oe.messages), (unsigned long long)launch);

    /* Commit or abort */
    if (!m->spec) {
        m->frame_outcome = SENT;
    } else if (!v || v->cycle + VERDICT_LEAD > offered_last) {
        m->frame_outcome = LATE;
    } else if (v->tag != m->tag) {
        m->frame_outcome = PAIRING;
    } else {
        m->frame_outcome = v->send ? SENT : DROPPED;
    }
    /* A drop or a wrong tag in the FIFO while the message waits at the head resolves it without
       a frame; like a send verdict, it reaches the launch 3 cycles after it is accepted. */
    if (m->spec && v && v->cycle + 3 <= launch && (!v->send || v->tag != m->tag))
        oe_error("message %d: frame offered at %llu although its verdict (%s) came at %llu",
                 (int)(m - oe.messages), (unsigned long long)launch,
                 v->tag != m->tag ? "wrong tag" : "drop", (unsigned long long)v->cycle);
    if (m->parity) {
        m->frame_outcome = PARITY;
        raise_event(index, EV_PARITY, launch, NEVER);
    }
    commits = m->frame_outcome == SENT;
    if (commits == bad_fcs)
        oe_error("message %d: frame %s, expected %s (verdict %s at %lld, T %llu)",
                 (int)(m - oe.messages), bad_fcs ? "aborted" : "committed",
                 commits ? "commit" : "abort", !v ? "none" : v->send ? "send" : "drop",
                 v ? (long long)v->cycle : -1LL, (unsigned long long)offered_last);
    if (hdr->seq != (earlier ? s->rst_old_seq : s->snd_nxt))
        oe_error("message %d: sequence number %u, snd_nxt %u", (int)(m - oe.messages), hdr->seq,
                 earlier ? s->rst_old_seq : s->snd_nxt);
    if (s->fin_sent && !earlier)
        oe_error("message %d: frame after the session's FIN", (int)(m - oe.messages));
    /* A frame that had not started when its session reached CLOSED was withdrawn then, by
       a command or by a segment */
    if (m->closed_by != NEVER &&
        launch > m->closed_by + (uint64_t)(oe.windows[SPTR_OE_WIN_COMMAND] > oe.windows[SPTR_OE_WIN_CTL]
                                               ? oe.windows[SPTR_OE_WIN_COMMAND]
                                               : oe.windows[SPTR_OE_WIN_CTL]))
        oe_error("message %d: frame offered at %llu, its session reached CLOSED by %llu",
                 (int)(m - oe.messages), (unsigned long long)launch,
                 (unsigned long long)m->closed_by);
    if (earlier && launch > s->open_cycle + (uint64_t)oe.windows[SPTR_OE_WIN_COMMAND])
        oe_error("message %d: frame offered at %llu on the session opened again at %llu after "
                 "it was taken", (int)(m - oe.messages), (unsigned long long)launch,
                 (unsigned long long)s->open_cycle);
    if (hdr->flags != (SPTR_OE_ACK | SPTR_OE_PSH))
        oe_error("message %d: flags 0x%02x", (int)(m - oe.messages), hdr->flags);
    if (earlier) {
        /* It still moves that incarnation's snd_nxt, which its owed RST carries */
        m->seq = hdr->seq;
        if (!bad_fcs)
            s->rst_old_seq = hdr->seq + (uint32_t)m->actual;
    } else if (!bad_fcs) {
        commit(s, m);
    }
    return SPTR_OE_TX_MESSAGE;
}

/* Wire time of a frame of bytes bytes, as the engine counts it (Launch order) */
static uint64_t wire_cycles(int bytes)
{
    if (bytes < 60)
        bytes = 60;
    return ((uint64_t)(bytes + 24) * (uint64_t)oe.mac_rate + 65535) / 65536;
}

/* Earliest hand-over of the frame on m_mac whose first beat was offered at launch: 3 cycles
   before its first beat, or while the frame before it was on the wire. That frame's wire time
   is allowed 8 cycles of slack for where the engine's count of the wire starts. */
static uint64_t handover_earliest(uint64_t launch)
{
    uint64_t earliest = launch > 3 ? launch - 3 : 0;
    uint64_t wire = wire_cycles(oe.tx_before_bytes);

    if (oe.tx_before_first < launch && earliest <= oe.tx_before_first + wire + 8)
        earliest = oe.tx_before_first > 3 ? oe.tx_before_first - 3 : 0;
    return earliest;
}

/* A retransmission is handed over early only if it ends on the wire within SPEC_DELAY + 1 cycles
   of its hand-over, so a longer one is handed over 3 cycles before its first beat. Only the
   joining of a fast retransmission to a walk uses this bound. */
static uint64_t resend_handover(uint64_t launch, int length)
{
    if (wire_cycles(54 + length) > (uint64_t)oe.spec_delay + 1)
        return launch > 3 ? launch - 3 : 0;
    return handover_earliest(launch);
}

/* End of the segments whose commit was surely processed before cycle, which an expiry taken
   from then on walks */
static uint32_t committed_before(const session_t *s, uint64_t cycle, uint32_t from)
{
    uint32_t end = from;
    int k;

    for (k = 0; k < s->segment_count; k++) {
        const segment_t *g = &s->segments[k];

        if (oe.messages[g->message].deadline_beat + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] < cycle &&
            SEQ_LT(end, g->seq + (uint32_t)g->length))
            end = g->seq + (uint32_t)g->length;
    }
    return end;
}

/* A walk's resend handed over from cycle handover, launched at launch. A fast retransmission
   owed while the walk was pending or under way joins it, and a resend of the walk handed over
   after the fast retransmission surely took effect serves it. When the walk ends with a resend
   that may have been handed over before then, the fast retransmission may be owed apart and may
   still come, but it is not demanded. */
static void fast_joined(session_t *s, uint64_t handover, uint64_t launch, int ends)
{
    uint64_t effect;

    if (s->fast_allowed == 0 || s->fast_at == NEVER)
        return;
    effect = s->fast_at + (uint64_t)oe.windows[SPTR_OE_WIN_CTL];
    if (handover > effect) {
        s->fast_allowed = 0;
        s->fast_due = NEVER;
        s->fast_at = NEVER;
    } else if (ends && launch > s->fast_at + 3) {
        s->fast_due = NEVER;
    }
}

/* Which cause sends a data segment again: the next segment of a walk, the oldest
   unacknowledged one on an expiry, or on the third duplicate ACK */
static void retransmit_cause(int index, session_t *s, uint32_t seq, int length, uint64_t launch,
                             uint64_t end)
{
    int first, last, latest, k, oldest = 0, was;
    uint64_t handover = handover_earliest(launch), lo;
    uint64_t handed = resend_handover(launch, length);

    /* Karn's rule drops the measurement at the frame's last beat; an ACK that arrived before
       then but is judged only now still gives its sample */
    /* The ACK came between the frame's go (up to 16 cycles before its first beat, or from its
       hand-over) and its last beat */
    if (s->saved &&
        (launch <= s->saved_at + 16 || handover <= s->saved_at + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]) &&
        s->saved_at <= end + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]) {
        double lo, hi;

        if (s->saved_have) {
            lo = s->srtt_lo;
            hi = s->srtt_hi;
            rtt_union(&lo, &hi, s->saved_srtt_lo, s->saved_srtt_hi);
            s->srtt_lo = lo;
            s->srtt_hi = hi;
            lo = s->var_lo;
            hi = s->var_hi;
            rtt_union(&lo, &hi, s->saved_var_lo, s->saved_var_hi);
            s->var_lo = lo;
            s->var_hi = hi;
        } else {
            s->have_srtt = 2;
        }
        s->rto_lo = s->saved_rto_lo < s->rto_lo ? s->saved_rto_lo : s->rto_lo;
        s->rto_hi = s->saved_rto_hi > s->rto_hi ? s->saved_rto_hi : s->rto_hi;
        s->prev_sample_doubt = 1;
    }
    s->saved = 0;
    if (s->timing) {
        s->dropped = 1;
        s->dropped_end = s->timed_end;
        s->dropped_start = s->timed_start;
        s->dropped_at = end;
    }
    s->timing = 0;
    s->alt = 0;
    if (s->now.state == S_CLOSED) {
        const snapshot_t *closed = &s->history[s->history_count - 1];
        uint64_t by = closed->sure > closed->cycle ? closed->sure : closed->cycle;

        if (launch > by + (uint64_t)oe.windows[SPTR_OE_WIN_CTL])
            oe_error("session %d: retransmission at %u launched at %llu, after the session closed",
                     index, seq, (unsigned long long)launch);
        return;
    }
    /* The oldest segment as the hand-over saw it: an ACK counts there only from 9 cycles after
       its last beat, and the hand-over may come while the frame before is on the wire */
    in_force(s, handover, oe.windows[SPTR_OE_WIN_CTL] + 1, &first, &latest);
    in_force(s, launch, oe.windows[SPTR_OE_WIN_CTL], &latest, &last);
    for (k = first; k <= last; k++)
        if (SEQ_LE(seq, s->history[k].snd_una) && SEQ_LT(s->history[k].snd_una, seq + (uint32_t)length))
            oldest = 1;
    /* A segment whose ACK counted at the hand-over is not resent */
    for (k = 0; k < s->segment_count; k++) {
        const message_t *m = &oe.messages[s->segments[k].message];

        if (s->segments[k].seq != seq || m->acked_cycle == NEVER)
            continue;
        if (m->acked_cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] < handover)
            oe_error("session %d: retransmission at %u launched at %llu, handed over from %llu, its "
                     "segment acknowledged at %llu", index, seq, (unsigned long long)launch,
                     (unsigned long long)handover, (unsigned long long)m->acked_cycle);
        break;
    }

    /* The next segment of a walk that may as well begin the walk of a later expiry: both are
       allowed, the expiry counted only at most */
    if (s->walk && SEQ_LE(s->walk_next, seq) && SEQ_LT(seq, s->walk_end) && oldest &&
        s->timer == TM_DATA && !s->owed && !s->timer_lost && launch >= expiry_lo(s)) {
        expiry_at_most(s, expiry_hi(s), launch);
        s->walk_next = seq + (uint32_t)length;
        s->walk_end = s->snd_nxt - (uint32_t)s->fin_sent;
        s->walk = SEQ_LT(s->walk_next, s->walk_end);
        s->walk_sure = s->walk_next;
        fast_joined(s, handed, launch, !s->walk);
        return;
    }

    /* The next segment of a walk, unless it starts a new walk on a later expiry */
    if (s->walk && SEQ_LE(s->walk_next, seq) && SEQ_LT(seq, s->walk_end) &&
        !(oldest && s->timer == TM_DATA && (s->owed || launch >= expiry_lo(s)))) {
        /* A walk taken for an older one may be that of a later expiry, with its later limit */
        if (s->owed_walk && SEQ_LT(s->walk_end, s->owed_limit))
            s->walk_end = s->owed_limit;
        s->owed_walk = 0;
        /* So may the walk that a frame taken as a fast retransmission began */
        if (s->fast_expiry && s->fast_launch && seq == s->fast_end) {
            if (SEQ_LT(s->walk_end, s->snd_nxt - (uint32_t)s->fin_sent))
                s->walk_end = s->snd_nxt - (uint32_t)s->fin_sent;
            s->fast_launch = 0;
        }
        /* The oldest segment may as well begin the walk of an expiry that came just before an
           ACK restarted the timer */
        if (oldest && (s->prev_owed || (s->prev_lo != NEVER && launch >= s->prev_lo &&
                                        s->prev_lo <= s->prev_until)))
            s->walk_known = 0;
        s->walk_next = seq + (uint32_t)length;
        s->walk = SEQ_LT(s->walk_next, s->walk_end);
        fast_joined(s, handed, launch, !s->walk);
        return;
    }
    if (!oldest && !pending_for(index) && seq == s->fast_end && s->fast_launch) {
        /* The segment taken as a fast retransmission began a walk of an expiry, which replaces
           any older walk whose segments were acknowledged before it could send them */
        s->fast_allowed++;
        s->timer = TM_DATA;
        if (expiry(index, s, s->fast_launch, "retransmission", 0)) {
            s->walk_next = seq + (uint32_t)length;
            s->walk_end = s->snd_nxt - (uint32_t)s->fin_sent;
            s->walk = SEQ_LT(s->walk_next, s->walk_end);
            s->walk_sure = s->walk_next;
        }
        s->fast_launch = 0;
        return;
    }
    if (!oldest && !pending_for(index) && !s->walk && !s->walk_known && seq == s->rtx_end) {
        /* The frames taken as the end of an older walk began the walk of a later expiry,
           whose limit is the later snd_nxt */
        s->walk_next = seq + (uint32_t)length;
        s->walk_end = s->snd_nxt - (uint32_t)s->fin_sent;
        s->walk = SEQ_LT(s->walk_next, s->walk_end);
        s->walk_sure = s->walk_next;
        s->rtx_end = s->walk_next;
        s->retries_hi++;
        s->rto_hi = s->rto_hi * 2 > oe.rto_max ? oe.rto_max : s->rto_hi * 2;
        return;
    }
    if (!oldest && !pending_for(index)) {
        oe_error("session %d: retransmission at %u out of order (snd_una %u, walk at %u)", index,
                 seq, s->now.snd_una, s->walk ? s->walk_next : s->now.snd_una);
        return;
    }
    /* A fast retransmission owed while a walk is under way with an unacknowledged segment left
       below its limit is served by that walk, which goes on in order, so the oldest segment
       does not come again. Every frame before this one on m_mac has been judged, so the walk's
       next segment is still to be handed over. */
    if (s->fast_allowed > 0 && s->fast_at != NEVER && s->walk && SEQ_LT(seq, s->walk_next) &&
        SEQ_LT(s->walk_next, s->walk_sure) && SEQ_LT(s->now.snd_una, s->walk_sure) &&
        handed > s->fast_at) {
        oe_error("session %d: retransmission at %u launched at %llu out of order: the walk under way "
                 "at %u serves the fast retransmission owed from the third duplicate ACK at %llu",
                 index, seq, (unsigned long long)launch, s->walk_next, (unsigned long long)s->fast_at);
        return;
    }
    /* A fast retransmission owed before an ACK advanced snd_una is still sent when its
       hand-over came before that ACK counted, 9 cycles after the ACK's last beat */
    if (s->fast_allowed > 0 && s->fast_grace && handover > s->fast_grace) {
        s->fast_allowed = 0;
        s->fast_grace = 0;
        s->fast_at = NEVER;
    }
    /* A fast retransmission owed while the timer may just have expired: the frame may be
       either, so it is taken as the fast one with the expiry counted at most. A walk that
       follows it from its end shows the expiry (below). */
    if (s->fast_allowed > 0 && !(s->owed && s->timer == TM_DATA) &&
        (s->timer != TM_DATA || launch <= expiry_hi(s))) {
        s->fast_expiry = s->timer == TM_DATA && !s->timer_lost && launch >= expiry_lo(s);
        if (s->fast_expiry)
            expiry_at_most(s, expiry_hi(s), launch);
        s->fast_allowed--;
        if (s->fast_allowed == 0)
            s->fast_at = NEVER;
        s->fast_due = NEVER;
        s->fast_end = seq + (uint32_t)length;
        s->fast_launch = launch;
        return;
    }
    if (s->timer != TM_DATA && s->fast_allowed == 0 && !s->prev_owed &&
        !(s->prev_lo != NEVER && launch >= s->prev_lo)) {
        oe_error("session %d: retransmission at %u launched at %llu with no timer running and no "
                 "third duplicate ACK", index, seq, (unsigned long long)launch);
        return;
    }
    /* A timer that an ACK stopped after this frame was launched stays stopped */
    was = s->timer;
    s->timer = TM_DATA;
    s->resend_stopped = was != TM_DATA;
    lo = s->owed ? s->owed_lo : expiry_lo(s);
    if (expiry(index, s, launch, "retransmission", 0)) {
        s->walk_next = seq + (uint32_t)length;
        s->walk_end = s->snd_nxt - (uint32_t)s->fin_sent;
        s->walk = SEQ_LT(s->walk_next, s->walk_end);
        s->walk_sure = committed_before(s, lo, s->walk_next);
        s->walk_known = 1;
        s->owed_walk = 0;
        fast_joined(s, handed, launch, !s->walk);
    }
    if (was != TM_DATA)
        s->timer = was;
}

static int retransmission(int index, const sptr_oe_hdr_t *hdr, const uint8_t *payload, int length,
                          uint64_t launch, uint64_t offered_last)
{
    session_t *s = &oe.session[index];
    int i;

    for (i = s->segment_count - 1; i >= 0; i--) {
        segment_t *seg = &s->segments[i];

        if (seg->seq == hdr->seq) {
            if (seg->length != length || memcmp(s->stream + seg->offset, payload, (size_t)length))
                oe_error("session %d: retransmission at %u differs from the segment first sent",
                         index, hdr->seq);
            oe.retransmits[index]++;
            if (offered_last > oe.messages[seg->message].rtx_hold)
                oe.messages[seg->message].rtx_hold = offered_last;
            retransmit_cause(index, s, hdr->seq, length, launch, oe.cycle);
            s->rtx_end = hdr->seq + (uint32_t)length;
            /* A walk that read up to the FIN sends the FIN again after its last segment, and a
               fast retransmission owed meanwhile may come between the two */
            if (s->fin_sent && !s->walk && s->rtx_end == s->snd_nxt - 1 &&
                !(s->fast_launch == launch && s->fast_end == s->rtx_end))
                s->walk_fin = 1;
            return SPTR_OE_TX_RETRANSMIT;
        }
    }
    oe_error("session %d: data at %u (%d bytes) is neither snd_nxt %u nor a segment sent", index,
             hdr->seq, length, s->snd_nxt);
    return SPTR_OE_TX_ERROR;
}

static int session_frame(int index, const sptr_oe_hdr_t *hdr, const uint8_t *payload, int length,
                         int bad_fcs, uint64_t launch, uint64_t offered_last, uint64_t cycle)
{
    session_t *s = &oe.session[index];
    int flags = hdr->flags;

    check_header(index, hdr, flags == SPTR_OE_SYN, launch);

    if (length > 0) {
        if (hdr->seq == s->snd_nxt || earlier_waiting(index, payload, length))
            return message_frame(index, hdr, payload, length, bad_fcs, launch, offered_last, cycle);
        if (bad_fcs) {
            int i, known = 0;

            for (i = 0; i < s->segment_count; i++)
                known |= s->segments[i].seq == hdr->seq && s->segments[i].parity;
            if (!known)
                oe_error("session %d: retransmission aborted", index);
            else
                parity_reset(index, s, launch, cycle);
            return SPTR_OE_TX_RETRANSMIT;
        }
        /* A resend that started before the latest open belongs to the incarnation before it,
           whose segments the open cleared; it runs to its end and is counted, but it must have
           started before that incarnation reached CLOSED */
        if (s->closed_at != NEVER && launch < s->open_cycle) {
            if (launch > s->closed_at + (uint64_t)oe.windows[SPTR_OE_WIN_CTL])
                oe_error("session %d: retransmission at %u offered at %llu, the session reached "
                         "CLOSED by %llu", index, hdr->seq, (unsigned long long)launch,
                         (unsigned long long)s->closed_at);
            oe.retransmits[index]++;
            return SPTR_OE_TX_RETRANSMIT;
        }
        return retransmission(index, hdr, payload, length, launch, offered_last);
    }
    if (bad_fcs)
        oe_error("session %d: control frame aborted (flags 0x%02x)", index, flags);
    if (flags == SPTR_OE_SYN) {
        /* TIME_WAIT and failed opens end on timers the model does not run, so an open command
           taken then shows first as this SYN */
        if (s->open_pending && (s->now.state == S_TIME_WAIT || s->now.state == S_SYN_SENT ||
                                s->now.state == S_CLOSED)) {
            s->open_pending = 0;
            s->now.state = S_CLOSED;
            command(index, s, 1, cycle);
        }
        if (s->now.state != S_SYN_SENT || hdr->seq != s->iss) {
            oe_error("session %d: SYN at %u in state %d", index, hdr->seq, s->now.state);
        } else if (s->syns++ == 0) {
            /* snd_nxt keeps its old value until the SYN has been sent */
            s->snd_nxt_before = s->snd_nxt;
            s->snd_nxt_changed = offered_last;
            s->snd_nxt = s->iss + 1;
            s->start_lo = offered_last;
            s->start_hi = offered_last + (uint64_t)oe.windows[SPTR_OE_WIN_CTL];
        } else {
            expiry(index, s, launch, "SYN again", 0);
        }
    } else if (flags == (SPTR_OE_RST | SPTR_OE_ACK) && s->rst_old_until &&
               hdr->seq == s->rst_old_seq) {
        /* The RST owed before the open may start only until the open has taken effect, and
           never touches the new incarnation */
        if (launch > s->rst_old_until)
            oe_error("session %d: RST of the incarnation before the open offered at %llu, the "
                     "open took effect by %llu", index, (unsigned long long)launch,
                     (unsigned long long)s->rst_old_until);
        s->rst_old_until = 0;
    } else if (flags == (SPTR_OE_RST | SPTR_OE_ACK)) {
        if (hdr->seq != s->snd_nxt)
            oe_error("session %d: RST at %u, snd_nxt %u", index, hdr->seq, s->snd_nxt);
        if (s->rst_owed) {
            s->rst_owed = 0;
            s->rst_since = NEVER;
        } else if (maybe_reset(s, launch) && s->parity_from != NEVER) {
            parity_reset(index, s, s->parity_from, launch);
            s->rst_owed = 0;
            s->rst_since = NEVER;
        } else if (s->rst_barred && s->now.state == S_CLOSED) {
            oe_error("session %d: RST after an abort in SYN_SENT", index);
        } else if (s->now.state != S_CLOSED && (s->timer == TM_DATA || s->timer == TM_PROBE)) {
            /* Retries ran out */
            uint64_t lo = s->timer_lost ? s->start_lo : expiry_lo(s);

            if (expiry(index, s, launch, "RST", 1))
                timer_close(index, s, EV_RETRY_RESET, lo, launch);
        } else {
            oe_error("session %d: RST in state %d with no abort, parity reset or retries run out",
                     index, s->now.state);
        }
        if (s->now.state != S_CLOSED) {
            s->now.state = S_CLOSED;
            s->now.by_fin = 0;
            s->reset_closed = 1;
            close_session(s);
            record(s, cycle);
        }
    } else if (flags == (SPTR_OE_FIN | SPTR_OE_ACK)) {
        if (!s->now.closing)
            oe_error("session %d: FIN without a close command", index);
        if (hdr->seq != s->snd_nxt && !(s->fin_sent && hdr->seq == s->snd_nxt - 1))
            oe_error("session %d: FIN at %u, snd_nxt %u", index, hdr->seq, s->snd_nxt);
        if (!s->fin_sent) {
            s->fin_sent = 1;
            s->snd_nxt_before = s->snd_nxt;
            s->snd_nxt_changed = offered_last;
            s->snd_nxt++;
            s->now.state = s->now.state == S_CLOSE_WAIT ? S_LAST_ACK : S_FIN_WAIT_1;
            s->now.by_fin = 1;
            timer_on_commit(s, offered_last, s->snd_nxt, 0);
            record(s, cycle);
        } else if (hdr->seq == s->snd_nxt - 1) {
            /* The FIN ends a walk, or is all a walk sends */
            s->timing = 0;
            if (s->walk || s->walk_fin) {
                s->walk = 0;
                s->walk_fin = 0;
            } else {
                expiry(index, s, launch, "FIN again", 0);
            }
        }
    } else if (flags == SPTR_OE_ACK) {
        int first, last, k, probe = 0, zero = 0;

        in_force(s, launch, oe.windows[SPTR_OE_WIN_CTL], &first, &last);
        for (k = first; k <= last; k++) {
            if (hdr->seq == s->history[k].snd_una - 1)
                probe = 1;
            if (s->history[k].snd_wnd == 0)
                zero = 1;
        }
        if (hdr->seq != s->snd_nxt && !probe)
            oe_error("session %d: pure ACK at %u, snd_nxt %u", index, hdr->seq, s->snd_nxt);
        if (hdr->seq != s->snd_nxt && probe) {
            if (s->timer == TM_PROBE)
                expiry(index, s, launch, "window probe", 0);
            else if (!zero && !pending_for(index))
                oe_error("session %d: window probe at %u with the peer's window open", index, hdr->seq);
        }
    } else {
        oe_error("session %d: frame with flags 0x%02x", index, flags);
    }
    return SPTR_OE_TX_CONTROL;
}

int sptr_oe_mac_tx_beat(uint64_t data, int keep, int last, int bad_fcs, uint64_t offered,
                        uint64_t cycle)
{
    sptr_oe_hdr_t hdr;
    int i, result, offset, length, index, kind, frame_bytes;

    advance(cycle);
    oe.tx_busy_cycle = cycle;
    if (oe.tx_length == 0 && !oe.tx_overflow) {
        oe.tx_before_first = oe.tx_offered_first;
        oe.tx_before_bytes = oe.tx_last_bytes;
        oe.tx_offered_first = offered;
    }
    for (i = 0; i < 8; i++) {
        if (!((keep >> i) & 1))
            continue;
        if (oe.tx_length < OE_FRAME_MAX)
            oe.tx_frame[oe.tx_length++] = (uint8_t)(data >> (8 * i));
        else
            oe.tx_overflow = 1;
    }
    if (!last)
        return SPTR_OE_TX_NONE;

    length = oe.tx_length;
    frame_bytes = length;
    oe.tx_last_bytes = frame_bytes;
    oe.tx_length = 0;
    if (oe.tx_overflow) {
        oe.tx_overflow = 0;
        oe_error("frame longer than %d bytes on m_mac", OE_FRAME_MAX);
        return SPTR_OE_TX_ERROR;
    }
    result = sptr_oe_p_decode(oe.tx_frame, length, &hdr, &offset, &length);
    index = result == SPTR_OE_P_OK ? find_session(&hdr) : -1;
    if (result != SPTR_OE_P_OK && frame_bytes >= 54) {
        const uint8_t *f = oe.tx_frame;

        /* A session's frame that fails a check is the engine's fault, never a host frame */
        hdr.src_ip = ((uint32_t)f[26] << 24) | ((uint32_t)f[27] << 16) | ((uint32_t)f[28] << 8) | f[29];
        hdr.dst_ip = ((uint32_t)f[30] << 24) | ((uint32_t)f[31] << 16) | ((uint32_t)f[32] << 8) | f[33];
        hdr.src_port = (uint16_t)((f[34] << 8) | f[35]);
        hdr.dst_port = (uint16_t)((f[36] << 8) | f[37]);
        if (find_session(&hdr) >= 0) {
            oe_error("session %d: frame fails decode check %d", find_session(&hdr), result);
            return SPTR_OE_TX_ERROR;
        }
    }
    if (index < 0) {
        count_ip_id(0, 1);
        memcpy(oe.other_frame, oe.tx_frame, (size_t)frame_bytes);
        oe.other_length = frame_bytes;
        host_frame_out(oe.tx_frame, frame_bytes, bad_fcs, oe.tx_offered_first);
        return SPTR_OE_TX_OTHER;
    }
    /* A frame may start within 8 cycles of the write that cleared transmit enable */
    if (!(oe.control & 1) && (!(oe.control_before & 1) || oe.tx_offered_first > oe.control_cycle + 8))
        oe_error("session %d: frame started with transmit disabled", index);
    if (frame_bytes != 14 + hdr.ip_total)
        oe_error("session %d: frame of %d bytes for an IP total length of %d", index, frame_bytes,
                 hdr.ip_total);
    kind = session_frame(index, &hdr, oe.tx_frame + offset, length, bad_fcs,
                         oe.tx_offered_first, offered, cycle);
    for (i = 0; i < OE_MAX_SESSIONS; i++)
        if (cycle > oe.session[i].saved_at + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] + 64 + 2 * OE_FRAME_MAX / 8)
            oe.session[i].saved = 0;
    if (bad_fcs)
        count_ip_id(1, 0);
    if (!bad_fcs) {
        int frame_length = offset + length;
        int keep_frame = 1;

        if (oe.hook)
            keep_frame = oe.hook(0, oe.tx_frame, &frame_length, cycle, oe.hook_context);
        if (keep_frame) {
            int got = sptr_oe_p_decode(oe.tx_frame, frame_length, &hdr, &offset, &length);
            int venue = got == SPTR_OE_P_OK ? venue_match(&hdr) : -1;

            if (venue >= 0)
                venue_from_engine(venue, oe.tx_frame, frame_length, cycle);
            else if (!oe.hook)
                oe_error("session %d: frame for no venue session", index);
        }
    }
    return kind;
}

/* FRAMES TO THE ENGINE */

static held_t *held_entry(int64_t number)
{
    if (number < oe.held_base || number >= oe.held_base + oe.held_count)
        return NULL;
    return &oe.held[number - oe.held_base];
}

static void expect_packet(int index, const uint8_t *bytes, int length)
{
    packet_t *p;
    held_t *h = held_entry(oe.taking - 1);

    /* Delivered packets are dropped from the front now and then */
    if (oe.packet_head > 4096) {
        memmove(oe.packets, oe.packets + oe.packet_head,
                (size_t)(oe.packet_count - oe.packet_head) * sizeof(*oe.packets));
        oe.packet_count -= oe.packet_head;
        oe.packet_head = 0;
    }
    GROW(oe.packets, oe.packet_capacity, oe.packet_count + 1);
    p = &oe.packets[oe.packet_count++];
    p->session = index;
    p->length = length;
    p->held = oe.taking - 1;
    if (h) {
        h->delivered = 1;
        h->beats = (length + 7) / 8;
    }
    memcpy(p->data, bytes, (size_t)length);
}

/* Every message still holding space is looked at, because an ACK can come after hundreds of
   other messages when the peer's segments are dropped for room */
static void note_acked(int index, uint32_t ack, uint64_t cycle)
{
    session_t *s = &oe.session[index];
    int i;

    for (i = s->held_first; i < s->held_count; i++) {
        message_t *m = &oe.messages[s->held[i]];

        if (!m->has_frame || m->aborted || !SEQ_LE(m->seq + (uint32_t)m->actual, ack))
            continue;
        if (m->maybe_acked == NEVER)
            m->maybe_acked = cycle;
        if (m->acked_cycle == NEVER && !oe.room_doubt)
            m->acked_cycle = cycle;
    }
}

/* A frame whose room is in doubt may have been dropped for room before session control saw it */
static void count_drop(int cause, int certain)
{
    if (certain && !oe.room_doubt)
        oe.drops_least[cause]++;
    oe.drops_most[cause]++;
}

/* Session control's decision on a checked segment, as the specification gives it */
static void segment_in(int index, const sptr_oe_hdr_t *hdr, const uint8_t *payload, int length,
                       uint64_t cycle)
{
    session_t *s = &oe.session[index];
    snapshot_t *now = &s->now;
    int fin = (hdr->flags & SPTR_OE_FIN) != 0;
    uint64_t late = cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL];
    int changed = 0;

    if (now->state == S_SYN_SENT) {
        /* An answer counts only once the SYN has been sent and snd_nxt is ISS + 1 */
        int answers = hdr->ack == s->iss + 1 && hdr->ack == s->snd_nxt;

        if ((hdr->flags & (SPTR_OE_SYN | SPTR_OE_ACK)) == (SPTR_OE_SYN | SPTR_OE_ACK) &&
            !(hdr->flags & SPTR_OE_RST) && answers) {
            now->state = S_ESTABLISHED;
            now->rcv_nxt = hdr->seq + 1;
            now->snd_una = s->iss + 1;
            now->snd_wnd = hdr->window;
            now->peer_mss = hdr->mss >= 0 ? hdr->mss : 536;
            s->timer = TM_OFF;
            s->retries_lo = s->retries_hi = 0;
            probe_timer(s, cycle);
            raise_event(index, EV_OPENED, cycle + 1, late + EVENT_LATENCY);
            record(s, cycle);
        } else if ((hdr->flags & SPTR_OE_RST) && (hdr->flags & SPTR_OE_ACK) && answers) {
            now->state = S_CLOSED;
            close_session(s);
            s->reset_closed = 1;
            raise_event(index, EV_OPEN_FAILED, cycle + 1, late + EVENT_LATENCY);
            record(s, cycle);
        } else {
            count_drop(DROP_SEGMENT, 1);
        }
        return;
    }
    if (now->state == S_CLOSED)
        return;

    /* RFC 5961. Every drop by session control counts as DROP_SEGMENT but an RST that closes
       the session. */
    if (hdr->flags & SPTR_OE_RST) {
        if (hdr->seq == now->rcv_nxt) {
            now->state = S_CLOSED;
            now->by_fin = 0;
            close_session(s);
            raise_event(index, EV_PEER_RST, cycle + 1, late + EVENT_LATENCY);
            s->reset_closed = 1;
            record(s, cycle);
        } else {
            count_drop(DROP_SEGMENT, 1);
        }
        return;
    }
    if (hdr->flags & SPTR_OE_SYN) {
        count_drop(DROP_SEGMENT, 1);
        return;
    }

    /* Acceptability */
    if (length + fin == 0) {
        if (hdr->seq != now->rcv_nxt) {
            count_drop(DROP_SEGMENT, 1);
            return;
        }
    } else if (!(SEQ_LE(hdr->seq, now->rcv_nxt) &&
                 SEQ_LT(now->rcv_nxt, hdr->seq + (uint32_t)(length + fin)))) {
        count_drop(DROP_SEGMENT, 1);
        return;
    }
    if (!(hdr->flags & SPTR_OE_ACK)) {
        count_drop(DROP_SEGMENT, 1);
        return;
    }

    /* ACK */
    if (SEQ_LT(s->snd_nxt, hdr->ack)) {
        count_drop(DROP_SEGMENT, 1);
        return;
    }
    if (SEQ_LT(now->snd_una, hdr->ack)) {
        now->snd_una = hdr->ack;
        now->snd_wnd = hdr->window;
        note_acked(index, hdr->ack, cycle);
        timer_on_ack(s, hdr->ack, cycle);
        changed = 1;
        if (s->fin_sent && hdr->ack == s->snd_nxt) {
            if (now->state == S_FIN_WAIT_1) {
                now->state = S_FIN_WAIT_2;
            } else if (now->state == S_CLOSING) {
                now->state = S_TIME_WAIT;
                enter_time_wait(s, cycle);
            } else if (now->state == S_LAST_ACK) {
                now->state = S_CLOSED;
                now->by_fin = 1;
                close_session(s);
                raise_event(index, EV_CLOSED, cycle + 1, late + EVENT_LATENCY);
            }
        }
    } else if (hdr->ack == now->snd_una) {
        /* A duplicate needs data in flight, not only the FIN. A bare FIN counts. */
        if (length == 0 && SEQ_LT(now->snd_una, s->snd_nxt - (uint32_t)s->fin_sent) &&
            ++s->dup_acks == 3) {
            s->dup_acks = 0;
            if (s->fast_allowed == 0 || s->fast_at == NEVER)
                s->fast_at = cycle;
            s->fast_allowed++;
            s->fast_grace = 0;
            if (s->fast_due == NEVER)
                s->fast_due = late;
        }
        if (now->snd_wnd != hdr->window) {
            now->snd_wnd = hdr->window;
            changed = 1;
        }
    }
    probe_timer(s, cycle);

    /* Data and FIN */
    if (length > 0 && SEQ_LT(now->rcv_nxt, hdr->seq + (uint32_t)length) &&
        (now->state == S_ESTABLISHED || now->state == S_FIN_WAIT_1 || now->state == S_FIN_WAIT_2)) {
        int skip = (int)(now->rcv_nxt - hdr->seq);

        expect_packet(index, payload + skip, length - skip);
        now->rcv_nxt = hdr->seq + (uint32_t)length;
        changed = 1;
    } else if (length > 0 && SEQ_LT(now->rcv_nxt, hdr->seq + (uint32_t)length)) {
        /* New payload after the peer's FIN or in a closing state is dropped and ACKed */
        count_drop(DROP_SEGMENT, 1);
    }
    if (fin && hdr->seq + (uint32_t)length == now->rcv_nxt) {
        now->rcv_nxt++;
        if (now->state == S_ESTABLISHED) {
            now->state = S_CLOSE_WAIT;
            raise_event(index, EV_PEER_FIN, cycle + 1, late + EVENT_LATENCY);
        } else if (now->state == S_FIN_WAIT_1) {
            now->state = S_CLOSING;
        } else if (now->state == S_FIN_WAIT_2) {
            now->state = S_TIME_WAIT;
            enter_time_wait(s, cycle);
        }
        probe_timer(s, cycle);
        changed = 1;
    }
    if (changed)
        record(s, cycle);
}

/* Whether session control would deliver payload from the segment, by the rules of segment_in */
static int delivers(const arrival_t *a)
{
    const session_t *s = &oe.session[a->session];
    const sptr_oe_hdr_t *hdr = &a->hdr;
    uint32_t rcv_nxt = s->now.rcv_nxt;

    if (s->now.state != S_ESTABLISHED && s->now.state != S_FIN_WAIT_1 &&
        s->now.state != S_FIN_WAIT_2)
        return 0;
    if (a->length == 0 || (hdr->flags & (SPTR_OE_RST | SPTR_OE_SYN)) || !(hdr->flags & SPTR_OE_ACK))
        return 0;
    if (!(SEQ_LE(hdr->seq, rcv_nxt) && SEQ_LT(rcv_nxt, hdr->seq + (uint32_t)a->length)))
        return 0;
    return SEQ_LE(hdr->ack, s->snd_nxt);
}

/* ROOM IN THE RECEIVE BUFFER */

/* A packet's words are free the cycle after its last beat is taken, and a segment without a
   packet is freed with the segments before it once session control has had it. */
static int surely_freed(const held_t *h, uint64_t cycle)
{
    if (h->delivered)
        return h->done != NEVER && h->done + 1 <= cycle;
    return h->arrived + RCV_NXT_LATENCY <= cycle;
}

/* Words held at the cycle if the engine frees as late as it may */
static int words_most(uint64_t cycle)
{
    int words = 0, freed = 1, i;

    for (i = oe.held_first; i < oe.held_count; i++) {
        freed = freed && surely_freed(&oe.held[i], cycle);
        if (!freed)
            words += oe.held[i].words;
    }
    return words;
}

/* Words held at the cycle if the engine frees as early as it may. The specification sets no
   earliest cycle for freeing a delivered segment's words, so delivery may read packets ahead of
   m_rx, up to the read-ahead window in beats when one is set. The packet at the head of
   delivery may always be free, which also covers a beat taken in this cycle and not yet
   reported. */
static int words_least(uint64_t cycle)
{
    int budget = oe.windows[SPTR_OE_WIN_READ_AHEAD];
    int words = 0, freeable = 1, head = 1, i;

    for (i = oe.held_first; i < oe.held_count; i++) {
        const held_t *h = &oe.held[i];

        if (freeable && h->delivered && (h->done == NEVER || h->done > cycle)) {
            if (head || (h->start != NEVER && h->start <= cycle))
                head = 0;
            else if (budget >= h->beats)
                budget -= h->beats;
            else if (budget >= 0)
                freeable = 0;
        } else if (freeable && !h->delivered) {
            freeable = h->arrived + 1 <= cycle;
        }
        if (!freeable && h->certain)
            words += h->words;
    }
    return words;
}

/* Frames are judged in arrival order, so entries freed by one frame's first beat are free for
   every later frame */
static void release_words(uint64_t cycle)
{
    while (oe.held_first < oe.held_count && surely_freed(&oe.held[oe.held_first], cycle))
        oe.held_first++;
    if (oe.held_first > 4096) {
        memmove(oe.held, oe.held + oe.held_first,
                (size_t)(oe.held_count - oe.held_first) * sizeof(*oe.held));
        oe.held_count -= oe.held_first;
        oe.held_base += oe.held_first;
        oe.held_first = 0;
    }
}

/* The frame fits even if every word not surely freed is held */
static int room_certain(const arrival_t *a)
{
    return words_most(a->first) + a->words <= oe.rbuf_words - 1;
}

/* The frame does not fit even if every word that may be freed is free */
static int no_room_certain(const arrival_t *a)
{
    return words_least(a->cycle) + a->words > oe.rbuf_words - 1;
}

/* Session control takes a segment that passed the room check, or may have */
static void take(const arrival_t *a, int certain)
{
    held_t *h;

    if (a->length > 0) {
        GROW(oe.held, oe.held_capacity, oe.held_count + 1);
        h = &oe.held[oe.held_count++];
        h->words = a->words;
        h->certain = certain;
        h->delivered = 0;
        h->beats = 0;
        h->arrived = a->cycle;
        h->start = NEVER;
        h->done = NEVER;
        oe.taking = oe.held_base + oe.held_count;
    }
    if (certain && !oe.room_doubt && !maybe_reset(&oe.session[a->session], a->first)) {
        session_t *counted = &oe.session[a->session];

        counted->recent[counted->recent_next++ & 7] = a->cycle;
        oe.session[a->session].segments_least++;
        oe.session[a->session].retries_hi = 0;
    }
    oe.session[a->session].segments_most++;
    oe.session[a->session].retries_lo = 0;
    segment_in(a->session, &a->hdr, a->payload, a->length, a->cycle);
    oe.taking = 0;
}

static int pending_for(int session)
{
    int i;

    for (i = oe.arrival_head; i < oe.arrival_count; i++)
        if (oe.arrivals[i].session == session)
            return 1;
    return 0;
}

static void pop_arrival(void)
{
    oe.arrival_head++;
    if (oe.arrival_head == oe.arrival_count)
        oe.arrival_head = oe.arrival_count = 0;
}

/* A later waiting frame of the same session, arrived before the cycle, may have brought the
   same bytes (the peer retransmits a segment dropped for room) */
static int later_copy(const arrival_t *a, uint64_t before)
{
    int i;

    for (i = oe.arrival_head + 1; i < oe.arrival_count; i++)
        if (oe.arrivals[i].session == a->session && oe.arrivals[i].cycle < before)
            return 1;
    return 0;
}

/* Whether ACK numbers the engine sent while the frame waited behind others show it kept (1) or
   dropped (0): a frame offered 8 or more cycles after the segment carries rcv_nxt with it if it
   was kept. An ACK covering it proves nothing while a later copy may have brought the bytes. */
static int kept_by_acks(const arrival_t *a)
{
    const session_t *s = &oe.session[a->session];
    uint32_t end = a->hdr.seq + (uint32_t)a->length;
    int i;

    for (i = 0; i < s->acks_seen_count; i++) {
        const ack_seen_t *seen = &s->acks_seen[i];

        if (seen->launch < a->cycle + RCV_NXT_LATENCY)
            continue;
        if (SEQ_LT(seen->ack, end))
            return 0;
        if (!later_copy(a, seen->launch))
            return 1;
    }
    return -1;
}

static void drain_arrivals(void)
{
    while (oe.arrival_head < oe.arrival_count) {
        arrival_t *a = &oe.arrivals[oe.arrival_head];
        int fits = 1;

        if (a->doubtful)
            return;
        if (a->length > 0) {
            release_words(a->first);
            if (no_room_certain(a)) {
                count_drop(DROP_NO_ROOM, 1);
                pop_arrival();
                continue;
            }
            fits = room_certain(a);
        }
        if (!fits && delivers(a)) {
            int known = kept_by_acks(a);

            if (known < 0) {
                a->doubtful = 1;
                return;
            }
            if (known) {
                take(a, 1);
            } else {
                count_drop(DROP_NO_ROOM, 1);
            }
            pop_arrival();
            continue;
        }

        /* A segment that delivers nothing leaves no trace either way, so only its count is open */
        oe.room_doubt = !fits;
        if (oe.room_doubt)
            oe.drops_most[DROP_NO_ROOM]++;
        take(a, fits);
        oe.room_doubt = 0;
        pop_arrival();
    }
}

/* The doubtful frame at the head was kept or dropped */
static void settle(int kept, int certain)
{
    arrival_t *a = &oe.arrivals[oe.arrival_head];

    if (kept) {
        session_t *s = &oe.session[a->session];
        int from = s->history_count, k;

        a->doubtful = 0;
        take(a, certain);
        /* A later copy from the peer may have brought the bytes instead, so what this segment
           changed is certain only from now */
        for (k = from; !certain && k < s->history_count; k++)
            if (s->history[k].sure < oe.cycle)
                s->history[k].sure = oe.cycle;
    } else {
        count_drop(DROP_NO_ROOM, 1);
    }
    pop_arrival();
    drain_arrivals();
}

/* An m_rx packet begins while nothing known is waiting: it shows whether doubtful frames were
   kept, by its session and first bytes. A packet that a later copy may have brought leaves the
   words of the doubtful frame uncertain. */
static void settle_by_packet(int dest, uint64_t data, int keep)
{
    while (oe.packet_head >= oe.packet_count && oe.arrival_head < oe.arrival_count &&
           oe.arrivals[oe.arrival_head].doubtful) {
        arrival_t *a = &oe.arrivals[oe.arrival_head];
        int skip = (int)(oe.session[a->session].now.rcv_nxt - a->hdr.seq);
        int count = a->length - skip < 8 ? a->length - skip : 8;
        int match = dest == a->session && keep == (1 << count) - 1, i;

        for (i = 0; match && i < count; i++)
            match = (uint8_t)(data >> (8 * i)) == a->payload[skip + i];
        settle(match, !later_copy(a, NEVER));
    }
}

/* An engine frame of the session offered at least 8 cycles after a doubtful frame's last beat
   carries rcv_nxt with or without it. An ACK covering the frame proves nothing while a later
   frame of the session that arrived before the launch may have brought the same bytes. */
static void settle_by_ack(int index, uint32_t ack, uint64_t launch)
{
    while (oe.arrival_head < oe.arrival_count && oe.arrivals[oe.arrival_head].doubtful) {
        arrival_t *a = &oe.arrivals[oe.arrival_head];
        int kept = SEQ_LE(a->hdr.seq + (uint32_t)a->length, ack);

        if (a->session != index || launch < a->cycle + RCV_NXT_LATENCY ||
            (kept && later_copy(a, launch)))
            return;
        settle(kept, 1);
    }
}

/* Highest rcv_nxt the session can reach by taking every waiting frame */
static uint32_t rcv_nxt_reach(int index)
{
    uint32_t reach = oe.session[index].now.rcv_nxt;
    int i;

    for (i = oe.arrival_head; i < oe.arrival_count; i++) {
        const arrival_t *a = &oe.arrivals[i];
        uint32_t end = a->hdr.seq + (uint32_t)a->length;

        if (a->session == index && SEQ_LE(a->hdr.seq, reach) && SEQ_LT(reach, end))
            reach = end;
    }
    return reach;
}

/* HOST PATH */

static int host_words_of(int length) { return (length + WORD_BYTES - 1) / WORD_BYTES; }

/* Words of the receive-side host FIFO held at cycle, at most (every frame not wholly taken by
   then) and at least (frames whose last beat m_host has not taken, less the one being taken) */
static void host_held(uint64_t first, uint64_t last, int *most, int *least)
{
    int i;

    *most = *least = 0;
    for (i = oe.host_rx_head; i < oe.host_rx_count; i++) {
        const host_frame_t *h = &oe.host_rx[i];

        if (h->done == NEVER || h->done >= first)
            *most += host_words_of(h->length);
        if (!h->doubtful && !h->started && (h->done == NEVER || h->done > last))
            *least += host_words_of(h->length);
    }
}

static void host_frame_in(const uint8_t *frame, int length, uint64_t cycle)
{
    host_frame_t *h;
    int most, least, words = host_words_of(length);

    host_held(oe.rx_first, cycle, &most, &least);
    if (least + words > oe.host_words) {
        count_drop(DROP_HOST_FULL, 1);
        return;
    }
    if (oe.host_rx_head > 256 && oe.host_rx_head == oe.host_rx_count)
        oe.host_rx_head = oe.host_rx_count = 0;
    GROW(oe.host_rx, oe.host_rx_capacity, oe.host_rx_count + 1);
    h = &oe.host_rx[oe.host_rx_count++];
    h->length = length;
    h->first = oe.rx_first;
    h->last = cycle;
    h->doubtful = most + words > oe.host_words;
    h->started = 0;
    h->done = NEVER;
    memcpy(h->data, frame, (size_t)length);
    if (h->doubtful)
        oe.drops_most[DROP_HOST_FULL]++;
}

/* The receive checks in the specification's order */
static void frame_in(const uint8_t *frame, int length, int error, uint64_t cycle)
{
    sptr_oe_hdr_t hdr;
    int offset, payload, i, result;

    if (!oe.rx_enabled)
        return;
    if (error) {
        count_drop(DROP_MAC_ERROR, 1);
        return;
    }
    result = sptr_oe_p_decode(frame, length, &hdr, &offset, &payload);
    if (result == SPTR_OE_P_ETHERTYPE) {
        host_frame_in(frame, length, cycle);
        return;
    }
    if (hdr.dst_mac != oe.local_mac && hdr.dst_mac != 0xFFFFFFFFFFFFull) {
        count_drop(DROP_ADDRESS, 1);
        return;
    }
    if (result == SPTR_OE_P_IP_HEADER || hdr.dst_ip != oe.local_ip) {
        count_drop(DROP_IP_HEADER, 1);
        return;
    }
    if (result == SPTR_OE_P_IP_CHECKSUM) {
        count_drop(DROP_IP_CHECKSUM, 1);
        return;
    }
    if (result == SPTR_OE_P_PROTOCOL) {
        host_frame_in(frame, length, cycle);
        return;
    }
    if (result == SPTR_OE_P_TCP_HEADER || result == SPTR_OE_P_TCP_CHECKSUM) {
        count_drop(result == SPTR_OE_P_TCP_HEADER ? DROP_TCP_HEADER : DROP_TCP_CHECKSUM, 1);
        return;
    }
    for (i = 0; i < oe.sessions; i++) {
        session_t *s = &oe.session[i];
        arrival_t *a;

        if (s->now.state == S_CLOSED || hdr.src_ip != s->remote_ip ||
            hdr.src_port != s->remote_port || hdr.dst_port != s->local_port)
            continue;
        GROW(oe.arrivals, oe.arrival_capacity, oe.arrival_count + 1);
        a = &oe.arrivals[oe.arrival_count++];
        a->session = i;
        a->first = oe.rx_first;
        a->cycle = cycle;
        a->words = (14 + hdr.ip_total + WORD_BYTES - 1) / WORD_BYTES;
        a->doubtful = 0;
        a->hdr = hdr;
        a->length = payload;
        memcpy(a->payload, frame + offset, (size_t)payload);
        drain_arrivals();
        return;
    }
    host_frame_in(frame, length, cycle);
}

int sptr_oe_mac_rx_poll(uint64_t cycle)
{
    int session;

    advance(cycle);
    while (oe.rx_length == 0) {
        int length, error;

        if (oe.host_in_head < oe.host_in_count) {
            host_frame_t *h = &oe.host_in[oe.host_in_head++];

            memcpy(oe.rx_frame, h->data, (size_t)h->length);
            oe.rx_length = h->length;
            oe.rx_session = -1;
            oe.rx_error = 0;
            break;
        }
        length = venue_ready(cycle, oe.rx_frame, &session, &error);
        if (length) {
            oe.rx_length = length;
            oe.rx_session = session;
            oe.rx_error = error;
            break;
        }
        length = venue_next(cycle, oe.rx_frame, &session);
        if (!length)
            return 0;
        if (oe.hook && !oe.hook(1, oe.rx_frame, &length, cycle, oe.hook_context))
            continue;
        venue_to_engine(session, oe.rx_frame, length, venue_error_next(session), cycle);
    }
    return (oe.rx_length + 7) / 8;
}

/* A frame for the host on s_mac */
void sptr_oe_v_host_frame(int kind, int length, uint64_t cycle)
{
    host_frame_t *h;
    sptr_oe_hdr_t hdr;
    uint8_t payload[OE_FRAME_MAX];
    int i, size;

    (void)cycle;
    if (length < 14)
        length = 14;
    if (length > OE_FRAME_MAX)
        length = OE_FRAME_MAX;
    if (kind != SPTR_OE_HOST_NOT_IP && length < 60)
        length = 60;
    if (oe.host_in_head > 256 && oe.host_in_head == oe.host_in_count)
        oe.host_in_head = oe.host_in_count = 0;
    GROW(oe.host_in, oe.host_in_capacity, oe.host_in_count + 1);
    h = &oe.host_in[oe.host_in_count++];
    memset(h, 0, sizeof(*h));
    h->length = length;
    for (i = 0; i < length; i++)
        h->data[i] = (uint8_t)oe_random();
    memset(&hdr, 0, sizeof(hdr));
    hdr.dst_mac = (oe_random() & 1) ? 0xFFFFFFFFFFFFull : oe.local_mac;
    hdr.src_mac = 0x020000000000ull | (oe_random() & 0xFFFFFF);
    if (kind == SPTR_OE_HOST_NOT_IP) {
        for (i = 0; i < 6; i++) {
            h->data[i] = (uint8_t)(hdr.dst_mac >> (40 - 8 * i));
            h->data[6 + i] = (uint8_t)(hdr.src_mac >> (40 - 8 * i));
        }
        h->data[12] = 0x08;
        h->data[13] = 0x06;
        return;
    }
    hdr.ethertype = 0x0800;
    hdr.ip_id = (uint16_t)oe_random();
    hdr.ip_frag = 0x4000;
    hdr.ttl = 64;
    hdr.protocol = kind == SPTR_OE_HOST_UDP ? 17 : 6;
    hdr.src_ip = oe.session[0].remote_ip ^ 0x00FF0000u;
    hdr.dst_ip = oe.local_ip;
    hdr.src_port = (uint16_t)(1024 + oe_random() % 60000);
    hdr.dst_port = (uint16_t)(1024 + oe_random() % 60000);
    if (kind == SPTR_OE_HOST_CLOSED) {
        hdr.src_ip = oe.session[0].remote_ip;
        hdr.src_port = (uint16_t)oe.session[0].remote_port;
        hdr.dst_port = (uint16_t)oe.session[0].local_port;
    }
    hdr.seq = oe_random();
    hdr.ack = oe_random();
    hdr.flags = SPTR_OE_ACK;
    hdr.window = 1000;
    hdr.mss = -1;
    size = length - 54;
    if (size < 0)
        size = 0;
    for (i = 0; i < size; i++)
        payload[i] = (uint8_t)oe_random();
    size = sptr_oe_p_encode(&hdr, payload, size, h->data);
    if (kind == SPTR_OE_HOST_UDP) {
        /* Any protocol but TCP goes to the host after the IP checks, whatever follows */
        h->data[23] = 17;
        h->data[24] = h->data[25] = 0;
        {
            uint16_t sum = sptr_oe_p_ip_checksum(h->data + 14);

            h->data[24] = (uint8_t)(sum >> 8);
            h->data[25] = (uint8_t)sum;
        }
    }
    (void)size;
}

void sptr_oe_host_rx_beat(uint64_t data, int keep, int last, int user, uint64_t cycle)
{
    int i;

    advance(cycle);
    oe.host_rx_used = 1;
    for (i = 0; i < 8; i++) {
        if (!((keep >> i) & 1))
            break;
        if (oe.host_rx_offset < OE_FRAME_MAX)
            oe.host_rx_bytes[oe.host_rx_offset++] = (uint8_t)(data >> (8 * i));
    }
    if (oe.host_rx_offset <= 8) {
        /* The frame being read is the first one not in doubt, or one of those before it */
        for (i = oe.host_rx_head; i < oe.host_rx_count; i++) {
            oe.host_rx[i].started = 1;
            if (!oe.host_rx[i].doubtful)
                break;
        }
    }
    if (!last)
        return;
    oe.host_rx_frames++;

    /* Frames in doubt ahead of the one delivered were dropped for room */
    while (oe.host_rx_head < oe.host_rx_count) {
        host_frame_t *h = &oe.host_rx[oe.host_rx_head];

        if (!h->doubtful || (h->length == oe.host_rx_offset &&
                             !memcmp(h->data, oe.host_rx_bytes, (size_t)h->length)))
            break;
        count_drop(DROP_HOST_FULL, 1);
        oe.drops_most[DROP_HOST_FULL]--;
        oe.host_rx_head++;
    }
    if (oe.host_rx_head >= oe.host_rx_count) {
        oe_error("m_host frame of %d bytes with no frame for the host received", oe.host_rx_offset);
    } else {
        host_frame_t *h = &oe.host_rx[oe.host_rx_head++];

        if (h->doubtful)
            h->doubtful = 0;
        if (user && oe.host_rx_parity > 0)
            oe.host_rx_parity--;
        else if (user)
            oe_error("m_host frame with tuser set (parity) and no parity error made");
        else if (oe.host_rx_parity > 0)
            oe_error("m_host frame without tuser after its parity error");
        if (h->length != oe.host_rx_offset || memcmp(h->data, oe.host_rx_bytes, (size_t)h->length))
            oe_error("m_host frame of %d bytes differs from the %d-byte frame received for the host "
                     "at cycle %llu", oe.host_rx_offset, h->length, (unsigned long long)h->last);
        h->done = cycle;
    }
    oe.host_rx_offset = 0;
}

void sptr_oe_host_tx_beat(uint64_t data, int keep, int last, uint64_t cycle)
{
    host_frame_t *h = &oe.host_tx_arriving;
    int i;

    advance(cycle);
    oe.host_tx_used = 1;
    if (h->length == 0 && !oe.host_tx_overflow)
        h->first = cycle;
    for (i = 0; i < 8; i++) {
        if (!((keep >> i) & 1))
            break;
        if (h->length < OE_FRAME_MAX)
            h->data[h->length++] = (uint8_t)(data >> (8 * i));
        else
            oe.host_tx_overflow = 1;
    }
    if (!last)
        return;
    h->last = cycle;
    if (oe.host_tx_overflow || h->length > HOST_FRAME_MAX) {
        oe.host_tx_dropped++;
    } else {
        if (oe.host_tx_head > 256 && oe.host_tx_head == oe.host_tx_count)
            oe.host_tx_head = oe.host_tx_count = 0;
        GROW(oe.host_tx, oe.host_tx_capacity, oe.host_tx_count + 1);
        oe.host_tx[oe.host_tx_count++] = *h;
        oe.host_tx_taken++;
    }
    h->length = 0;
    oe.host_tx_overflow = 0;
}

/* A frame of no session on m_mac must be the next s_host frame, whole */
static void host_frame_out(const uint8_t *frame, int length, int bad_fcs, uint64_t launch)
{
    host_frame_t *h;

    oe.host_tx_sent++;
    if (!oe.host_tx_used)
        return;
    if (oe.host_tx_head >= oe.host_tx_count) {
        oe_error("m_mac frame of %d bytes of no session and no s_host frame waiting", length);
        return;
    }
    h = &oe.host_tx[oe.host_tx_head++];
    if (h->length != length || memcmp(h->data, frame, (size_t)length))
        oe_error("m_mac host frame of %d bytes differs from the %d-byte s_host frame", length,
                 h->length);
    if (launch <= h->last)
        oe_error("m_mac host frame offered at %llu, before its last s_host beat at %llu",
                 (unsigned long long)launch, (unsigned long long)h->last);
    if (bad_fcs && oe.host_tx_parity > 0)
        oe.host_tx_parity--;
    else if (bad_fcs)
        oe_error("m_mac host frame ended with a bad FCS and no parity error made");
    else if (oe.host_tx_parity > 0)
        oe_error("m_mac host frame with a good FCS after its parity error");
}

uint64_t sptr_oe_mac_rx_beat(int index, uint64_t cycle, int *keep, int *last, int *error)
{
    uint64_t data;

    *error = 0;
    if (oe.rx_length == 0) {
        oe_error("s_mac beat %d asked with no frame waiting", index);
        *keep = 0;
        *last = 1;
        return 0;
    }
    data = sptr_oe_p_beat(oe.rx_frame, oe.rx_length, index, keep, last);
    if (index == 0) {
        oe.rx_first = cycle;
        oe.rx_enabled = (oe.control & 2) != 0;
    }
    if (*last) {
        *error = oe.rx_error;
        frame_in(oe.rx_frame, oe.rx_length, *error, cycle);
        oe.rx_length = 0;
    }
    return data;
}

/* STATUS */

static int allowed_without_frame(message_t *m, uint64_t cycle, int outcome)
{
    session_t *s = &oe.session[m->session];
    const verdict_t *v = verdict_of(m);
    int first, last, k, last_late;

    if (outcome == DROPPED || outcome == PAIRING) {
        if (!m->spec || !v || v->cycle >= cycle)
            return 0;
        return outcome == (v->tag != m->tag ? PAIRING : v->send ? -1 : DROPPED);
    }
    if (outcome != WINDOW && outcome != CLOSED_OUT)
        return 0;

    /* A drop or a wrong tag waiting in the FIFO resolves the message ahead of the launch
       checks, which come no earlier than the complete cycle */
    if (m->spec && v && (v->tag != m->tag || !v->send) && v->cycle < m->last + PLAIN_LATENCY)
        return 0;
    if (pending_for(m->session))
        return 1;
    if (outcome == CLOSED_OUT && (m->incarnation != s->incarnation || maybe_reset(s, cycle)))
        return 1;
    in_force(s, m->last + PLAIN_LATENCY, oe.windows[SPTR_OE_WIN_CTL], &first, &last);
    in_force(s, cycle, oe.windows[SPTR_OE_WIN_CTL], &k, &last_late);
    for (k = first; k <= last_late; k++) {
        const snapshot_t *snap = &s->history[k];
        int open = snap->state == S_ESTABLISHED || snap->state == S_CLOSE_WAIT;

        /* Every message taken before a close launches or resolves ahead of its FIN, so our own
           FIN never explains CLOSED */
        if (outcome == CLOSED_OUT && !open && !snap->by_fin)
            return 1;
        if (outcome == WINDOW && open && window_fails(s, snap, m->actual))
            return 1;
    }
    (void)last;
    return 0;
}

int sptr_oe_sts(uint64_t record_word, uint64_t cycle, uint64_t *expected)
{
    message_t *m;
    int outcome = (int)((record_word >> 20) & 0xF);
    int want = -1, ok = 1;
    uint32_t seq = 0;

    advance(cycle);
    if (oe.record_next >= oe.message_count || !oe.messages[oe.record_next].complete) {
        oe_error("status record %016llx with no complete message waiting",
                 (unsigned long long)record_word);
        *expected = 0;
        return 0;
    }
    m = &oe.messages[oe.record_next++];

    if (m->has_frame) {
        want = m->frame_outcome;
        seq = want == SENT ? m->seq : 0;
    } else if (outcome >= STATE && outcome <= SPACE && (m->intake & BIT(outcome))) {
        want = outcome;
    } else if (!(m->intake & ACCEPT)) {
        want = (m->intake & BIT(STATE)) ? STATE : (m->intake & BIT(LENGTH)) ? LENGTH : SPACE;
    } else if (allowed_without_frame(m, cycle, outcome)) {
        want = outcome;
    } else {
        const verdict_t *v = verdict_of(m);

        want = !m->spec ? WINDOW : (!v || v->cycle >= cycle) ? LATE
                                   : v->tag != m->tag ? PAIRING : v->send ? WINDOW : DROPPED;
        if (outcome == SENT || outcome == LATE)
            oe_error("message %d: outcome %d without a frame", oe.record_next - 1, outcome);
    }

    *expected = (uint64_t)(m->tag & 0xFFFF) | ((uint64_t)(m->session & 0xF) << 16) |
                ((uint64_t)(want & 0xF) << 20) | ((uint64_t)m->spec << 24) | ((uint64_t)seq << 32);
    if (*expected != record_word) {
        oe_error("message %d: status %016llx, expected %016llx", oe.record_next - 1,
                 (unsigned long long)record_word, (unsigned long long)*expected);
        ok = 0;
    }
    m->resolved = 1;
    m->outcome = want;
    m->record_cycle = cycle;
    if (want == PAIRING)
        raise_event(m->session, EV_PAIRING, m->has_frame ? m->deadline_beat : m->first,
                    cycle + EVENT_LATENCY);
    if (want >= STATE && want <= SPACE)
        m->intake = BIT(want);
    if (m->spec)
        oe.resolved_spec++;
    if (want >= 0 && want < OUTCOMES) {
        oe.counts[want]++;
        oe.session_counts[m->session][want]++;
    }
    return ok;
}

/* RECEIVED PAYLOAD */

void sptr_oe_rx_beat(uint64_t data, int keep, int last, int dest, int user, uint64_t cycle)
{
    packet_t *p;
    held_t *held;
    int i;

    advance(cycle);
    if (oe.rx_offset == 0)
        settle_by_packet(dest, data, keep);
    if (oe.packet_head >= oe.packet_count) {
        oe_error("m_rx beat with no segment accepted (session %d)", dest);
        return;
    }
    p = &oe.packets[oe.packet_head];
    held = held_entry(p->held);
    if (oe.rx_offset == 0 && held)
        held->start = cycle;
    if (dest != p->session || (user && !oe.session[p->session].rx_parity)) {
        oe_error("m_rx packet for session %d (tuser %d), expected session %d", dest, user,
                 p->session);
    }
    /* A byte that differs is reported at the packet's end, unless its tuser shows the parity
       error the testbench made */
    for (i = 0; i < 8; i++) {
        int at = oe.rx_offset + i;
        int want_keep = at < p->length;

        if (((keep >> i) & 1) != want_keep) {
            oe_error("m_rx beat %d: tkeep %02x, packet of %d bytes", oe.rx_beat, keep, p->length);
            break;
        }
        if (want_keep && (uint8_t)(data >> (8 * i)) != p->data[at] && oe.rx_bad_byte < 0) {
            oe.rx_bad_byte = at;
            oe.rx_bad_value = (uint8_t)(data >> (8 * i));
        }
    }
    oe.rx_offset += 8;
    oe.rx_beat++;
    if (last != (oe.rx_offset >= p->length))
        oe_error("m_rx tlast %d at byte %d of a %d-byte packet", last, oe.rx_offset, p->length);
    if (last || oe.rx_offset >= p->length) {
        session_t *s = &oe.session[p->session];

        if (oe.rx_bad_byte >= 0 && !(user && s->rx_parity))
            oe_error("m_rx session %d byte %d: %02x, expected %02x", p->session, oe.rx_bad_byte,
                     oe.rx_bad_value, p->data[oe.rx_bad_byte]);
        oe.rx_bad_byte = -1;
        /* The packet that holds the flipped word may come after others of the session */
        if (s->rx_parity && user) {
            s->rx_parity = 0;
            parity_reset(p->session, s, cycle, cycle + (uint64_t)oe.windows[SPTR_OE_WIN_CTL]);
        }
        GROW(s->delivered, s->delivered_capacity, s->delivered_length + p->length);
        memcpy(s->delivered + s->delivered_length, p->data, (size_t)p->length);
        s->delivered_length += p->length;
        if (held)
            held->done = cycle;
        oe.packet_head++;
        drain_arrivals();
        oe.rx_offset = 0;
        oe.rx_beat = 0;
    }
}

/* RESULTS */

int sptr_oe_m_state(int session) { return oe.session[session & 15].now.state; }
uint32_t sptr_oe_m_snd_nxt(int session) { return oe.session[session & 15].snd_nxt; }
uint32_t sptr_oe_m_snd_una(int session) { return oe.session[session & 15].now.snd_una; }
uint32_t sptr_oe_m_rcv_nxt(int session) { return oe.session[session & 15].now.rcv_nxt; }
int sptr_oe_m_messages(void) { return oe.message_count; }
int sptr_oe_m_pending(void) { return oe.message_count - oe.record_next; }

uint32_t sptr_oe_m_count(int outcome)
{
    return outcome >= 0 && outcome < OUTCOMES ? oe.counts[outcome] : 0;
}

int sptr_oe_m_owed(void)
{
    int owed = oe.resolved_spec - oe.verdict_count;

    return owed > 0 ? owed : 0;
}

int sptr_oe_final(uint64_t cycle)
{
    int i, reset;

    advance(cycle);
    while (oe.arrival_head < oe.arrival_count)
        settle(0, 1);
    if (oe.arriving)
        oe_error("final: a message is still arriving");
    if (oe.record_next != oe.message_count)
        oe_error("final: %d messages without a status record", oe.message_count - oe.record_next);
    if (oe.packet_head != oe.packet_count)
        oe_error("final: %d accepted segments never delivered on m_rx",
                 oe.packet_count - oe.packet_head);
    if (oe.verdict_count != oe.spec_count)
        oe_error("final: %d verdicts for %d speculative messages", oe.verdict_count, oe.spec_count);
    for (i = oe.host_rx_head; i < oe.host_rx_count; i++) {
        if (oe.host_rx[i].doubtful) {
            count_drop(DROP_HOST_FULL, 1);
            oe.drops_most[DROP_HOST_FULL]--;
        } else if (oe.host_rx_used) {
            oe_error("final: frame of %d bytes for the host, received at %llu, never on m_host",
                     oe.host_rx[i].length, (unsigned long long)oe.host_rx[i].last);
        }
    }
    oe.host_rx_head = oe.host_rx_count;
    if (oe.host_tx_head < oe.host_tx_count)
        oe_error("final: %d s_host frames never sent on m_mac", oe.host_tx_count - oe.host_tx_head);
    if (oe.host_rx_offset || oe.host_tx_arriving.length)
        oe_error("final: a host frame is still in the middle of a port");
    for (i = 0; i < oe.sessions; i++)
        if (oe.session[i].rx_parity)
            oe_error("final: session %d never delivered a packet with tuser after its parity error", i);
    for (i = 0; i < oe.sessions; i++)
        if (oe.session[i].parity_from != NEVER)
            oe_error("final: session %d never reset after its descriptor failed parity", i);
    for (i = 0; i < oe.floating_count; i++)
        oe_error("final: event %u of session %u read, never raised", oe.floating[i] & 0xF,
                 (oe.floating[i] >> 8) & 0xF);
    for (i = 0; i < oe.sessions; i++) {
        session_t *s = &oe.session[i];
        const uint8_t *bytes;
        int length = venue_rx_stream(i, &bytes);

        /* A session ended by a reset owes the venue only what the venue acknowledged */
        reset = s->now.state == S_CLOSED && (s->reset_closed || sptr_oe_v_state(i) == V_CLOSED);
        if (reset && length <= s->stream_length &&
            length >= (int)(s->now.snd_una - s->iss - 1) - (s->fin_sent && s->now.snd_una == s->snd_nxt))
            s->stream_length = length;
        if (length != s->stream_length ||
            (length && memcmp(bytes, s->stream, (size_t)length)))
            oe_error("final: session %d venue received %d bytes, SENT messages hold %d%s", i,
                     length, s->stream_length,
                     length == s->stream_length ? " with other contents" : "");
        /* After a reset of the session the venue's stream needs to be delivered only as far as
           the engine acknowledged it */
        length = venue_tx_stream(i, &bytes);
        if (reset && s->delivered_length < length) {
            if (s->delivered_length < sptr_oe_v_tx_acked(i))
                oe_error("final: session %d m_rx carried %d bytes, the engine acknowledged %d", i,
                         s->delivered_length, sptr_oe_v_tx_acked(i));
            length = s->delivered_length;
        } else if (sptr_oe_v_tx_acked(i) != length)
            oe_error("final: session %d venue has %d of %d bytes unacknowledged", i,
                     length - sptr_oe_v_tx_acked(i), length);
        if (s->delivered_length > length ||
            (s->delivered_length && memcmp(bytes, s->delivered, (size_t)s->delivered_length)))
            oe_error("final: session %d m_rx differs from the venue's stream", i);
        else if (s->delivered_length != length)
            oe_error("final: session %d m_rx carried %d of the venue's %d bytes", i,
                     s->delivered_length, length);
    }
    return oe.error_count;
}

int sptr_oe_mac_other_length(void) { return oe.other_length; }

uint64_t sptr_oe_mac_other_beat(int index)
{
    int keep, last;

    return sptr_oe_p_beat(oe.other_frame, oe.other_length, index, &keep, &last);
}

uint32_t sptr_oe_m_session_count(int session, int outcome)
{
    if (session < 0 || session >= OE_MAX_SESSIONS || outcome < 0 || outcome >= OUTCOMES)
        return 0;
    return oe.session_counts[session][outcome];
}

uint32_t sptr_oe_m_retransmits(int session)
{
    return session >= 0 && session < OE_MAX_SESSIONS ? oe.retransmits[session] : 0;
}

void sptr_oe_m_drops(int cause, uint32_t *least, uint32_t *most)
{
    int waiting = 0, i;

    *least = *most = 0;
    if (cause < 0 || cause >= DROP_CAUSES)
        return;
    for (i = oe.arrival_head; i < oe.arrival_count; i++)
        waiting += oe.arrivals[i].doubtful;
    *least = oe.drops_least[cause];
    *most = oe.drops_most[cause] + (cause == DROP_NO_ROOM ? (uint32_t)waiting : 0);
}

/* COUNTERS AND REGISTERS */

void sptr_oe_m_counter(int address, uint32_t *least, uint32_t *most)
{
    uint32_t waiting = (uint32_t)(oe.message_count - oe.record_next);
    int i;

    *least = *most = 0;
    address &= 0xFFF;
    if (address >= 0x100 && address < 0x100 + 4 * OUTCOMES) {
        *least = oe.counts[(address - 0x100) / 4];
        *most = *least + waiting;
    } else if (address >= 0x140 && address < 0x140 + 4 * DROP_CAUSES) {
        sptr_oe_m_drops((address - 0x140) / 4, least, most);
    } else if (address == 0x180) {
        *least = *most = oe.host_rx_frames;
    } else if (address == 0x184) {
        *least = *most = oe.host_tx_sent;
    } else if (address == 0x18C) {
        *least = *most = oe.host_tx_dropped;
    } else if (address == 0x188) {
        /* PAIRING outcomes at least; verdicts of the wrong tag discarded against messages that
           resolved otherwise may count too */
        *least = oe.counts[PAIRING];
        *most = *least + waiting;
        for (i = 0; i < oe.record_next; i++) {
            const message_t *m = &oe.messages[i];
            const verdict_t *v = verdict_of(m);

            if (m->spec && v && v->tag != m->tag && m->outcome != PAIRING)
                (*most)++;
        }
    } else if (address >= 0x200 && address < 0x200 + 16 * oe.sessions) {
        int session = (address - 0x200) / 16;
        const session_t *s = &oe.session[session];

        switch (address & 0xF) {
        case 0x0:
            *least = oe.session_counts[session][SENT];
            *most = *least + waiting;
            break;
        case 0x4: *least = *most = oe.retransmits[session]; break;
        case 0x8:
            *least = s->segments_least;
            *most = s->segments_most;
            for (i = oe.arrival_head; i < oe.arrival_count; i++)
                *most += oe.arrivals[i].session == session;
            break;
        default: break;
        }
    }
}

static int is_counter(int address)
{
    return (address >= 0x100 && address < 0x100 + 4 * OUTCOMES) ||
           (address >= 0x140 && address < 0x140 + 4 * DROP_CAUSES) ||
           (address >= 0x180 && address <= 0x18C) ||
           (address >= 0x200 && address < 0x200 + 16 * oe.sessions && (address & 0xF) <= 8);
}

/* States a STATE read at cycle may show: those in force in the segment and command windows,
   and CLOSED where a timer may have closed the session */
static int state_possible(int index, int state, uint64_t cycle)
{
    session_t *s = &oe.session[index];
    int window = oe.windows[SPTR_OE_WIN_CTL] > oe.windows[SPTR_OE_WIN_COMMAND]
                     ? oe.windows[SPTR_OE_WIN_CTL]
                     : oe.windows[SPTR_OE_WIN_COMMAND];
    int first, last, k;

    in_force(s, cycle, window, &first, &last);
    for (k = first; k <= last; k++)
        if (s->history[k].state == state)
            return 1;
    if (state == S_CLOSED) {
        if (maybe_reset(s, cycle))
            return 1;
        if (s->time_wait && s->now.state == S_TIME_WAIT && cycle >= s->tw_lo)
            return 1;
        if (s->timer == TM_SYN && s->retries_hi + 1 >= retry_limit() && cycle >= expiry_lo(s))
            return 1;
    }
    /* The segment the session is taking may move it on */
    return pending_for(index) && state != S_CLOSED;
}

/* Whether a read of the address returns zero as unmapped */
static int unmapped(int address)
{
    if (address < 0x050)
        return 0;
    if (address < 0x100 || (address >= 0x190 && address < 0x200) || address >= 0x400 + 64 * oe.sessions)
        return 1;
    if (address >= 0x128 && address < 0x140)
        return 1;
    if (address >= 0x164 && address < 0x180)
        return 1;
    if (address >= 0x200 && address < 0x400)
        return address >= 0x200 + 16 * oe.sessions || (address & 0xF) > 8;
    return address >= 0x400 && (address & 0x3F) > 0x34;
}

int sptr_oe_reg_read(int address, uint32_t data, uint64_t cycle, uint32_t *expected)
{
    int ok = -1;

    advance(cycle);
    address &= 0xFFC;
    *expected = data;
    if (address == 0x048)
        return sptr_oe_event(data, cycle, expected);
    if (unmapped(address)) {
        *expected = 0;
    } else if (address == 0x000) {
        *expected = 0x53504F45u;
    } else if (address == 0x004) {
        *expected = (uint32_t)oe.control;
        ok = data == *expected || (cycle <= oe.control_cycle + 8 && data == (uint32_t)oe.control_before);
    } else if (address >= 0x010 && address < 0x050) {
        int word = address / 4;

        *expected = oe.regs[word];
        ok = data == *expected || (cycle <= oe.regs_cycle[word] + 8 && data == oe.regs_before[word]);
    } else if (is_counter(address)) {
        uint32_t least, most;
        int k;

        sptr_oe_m_counter(address, &least, &most);
        /* A segment's count may lag its last beat by the segment window */
        if (address >= 0x200 && (address & 0xF) == 8) {
            const session_t *counted = &oe.session[(address - 0x200) / 16];

            for (k = 0; k < 8 && least > 0; k++)
                if (counted->recent[k] && counted->recent[k] + (uint64_t)oe.windows[SPTR_OE_WIN_CTL] + 8 > cycle)
                    least--;
        }
        *expected = least;
        ok = data >= least && data <= most;
    } else if (address >= 0x400) {
        int index = (address - 0x400) >> 6;
        session_t *s = &oe.session[index];
        int first, last, k;

        in_force(s, cycle, oe.windows[SPTR_OE_WIN_CTL], &first, &last);
        switch (address & 0x3F) {
        case 0x00: *expected = (uint32_t)s->send_enable; break;
        case 0x04: *expected = (uint32_t)(s->remote_mac >> 32); break;
        case 0x08: *expected = (uint32_t)s->remote_mac; break;
        case 0x0C: *expected = s->remote_ip; break;
        case 0x10: *expected = ((uint32_t)s->local_port << 16) | (uint32_t)s->remote_port; break;
        case 0x14: *expected = s->iss; break;
        case 0x18: *expected = (uint32_t)s->rcv_wnd; break;
        case 0x1C: *expected = (uint32_t)s->inflight; break;
        case 0x24:
            *expected = (uint32_t)s->now.state;
            ok = data < 16 && state_possible(index, (int)data, cycle);
            break;
        case 0x28:
            *expected = s->now.snd_una;
            ok = pending_for(index);
            for (k = first; k <= last; k++)
                ok = ok || data == s->history[k].snd_una;
            break;
        case 0x2C:
            /* SND_NXT reads its old value until the SYN has been sent */
            *expected = s->snd_nxt;
            ok = data == s->snd_nxt ||
                 (cycle <= s->snd_nxt_changed + 8 && data == s->snd_nxt_before);
            break;
        case 0x30:
            *expected = s->now.rcv_nxt;
            ok = pending_for(index) && SEQ_LE(s->history[first].rcv_nxt, data) &&
                 SEQ_LE(data, rcv_nxt_reach(index));
            for (k = first; k <= last; k++)
                ok = ok || data == s->history[k].rcv_nxt;
            break;
        case 0x34:
            *expected = ((uint32_t)s->now.peer_mss << 16) | (s->now.snd_wnd & 0xFFFF);
            ok = pending_for(index);
            for (k = first; k <= last; k++)
                ok = ok || data == (((uint32_t)s->history[k].peer_mss << 16) |
                                    (s->history[k].snd_wnd & 0xFFFF));
            break;
        default: ok = 1; break;   /* COMMAND */
        }
    } else {
        ok = 1;                   /* STATUS and PARITY are not modelled */
    }
    if (ok < 0)
        ok = data == *expected;
    if (!ok)
        oe_error("register 0x%03x read %08x at cycle %llu, expected %08x", address, data,
                 (unsigned long long)cycle, *expected);
    return ok;
}

/* EVENT READS */

/* A timer's change that the event shows before its latest cycle has passed */
static void event_evidence(int index, int code, uint64_t cycle)
{
    session_t *s = &oe.session[index];

    if (code == EV_CLOSED && s->time_wait && s->now.state == S_TIME_WAIT && cycle >= s->tw_lo)
        timer_close(index, s, EV_CLOSED, s->tw_lo, cycle);
    else if (code == EV_OPEN_FAILED && s->timer == TM_SYN && s->retries_lo + 1 >= retry_limit() &&
             cycle >= expiry_lo(s))
        timer_close(index, s, EV_OPEN_FAILED, expiry_lo(s), cycle);
    else if (code == EV_PARITY && s->parity_from != NEVER && cycle >= s->parity_from)
        parity_reset(index, s, s->parity_from, cycle);
    else if (code == EV_RETRY_RESET && maybe_reset(s, cycle)) {
        uint64_t lo = s->timer_lost ? s->start_lo : expiry_lo(s);

        timer_close(index, s, EV_RETRY_RESET, lo, cycle);
        s->rst_owed = 1;
    }
}

int sptr_oe_event(uint32_t word, uint64_t cycle, uint32_t *expected)
{
    int session = (int)((word >> 8) & 0xF), code = (int)(word & 0xF);
    int waiting = 0, i, pass;

    advance(cycle);
    *expected = 0;
    for (i = oe.event_first; i < oe.event_count; i++)
        waiting += !oe.events[i].popped && oe.events[i].earliest <= cycle;
    if (waiting > EVENT_FIFO)
        oe.event_loss = 1;
    while (oe.event_first < oe.event_count && oe.events[oe.event_first].popped)
        oe.event_first++;

    if (!(word >> 31)) {
        for (i = oe.event_first; i < oe.event_count; i++) {
            event_t *e = &oe.events[i];

            if (!e->popped && e->latest < cycle && !oe.event_loss) {
                *expected = (1u << 31) | ((uint32_t)e->session << 8) | (uint32_t)e->code;
                e->popped = 1;
                oe_error("EVENT read empty at cycle %llu, event %d of session %d raised by %llu",
                         (unsigned long long)cycle, e->code, e->session,
                         (unsigned long long)e->latest);
                return 0;
            }
        }
        return 1;
    }

    for (pass = 0; pass < 2; pass++) {
        for (i = oe.event_first; i < oe.event_count; i++) {
            event_t *e = &oe.events[i];

            if (e->popped || e->session != session)
                continue;
            if (e->code == code) {
                e->popped = 1;
                *expected = word;
                if (cycle < e->earliest) {
                    oe_error("event %d of session %d read at %llu, before its cause at %llu", code,
                             session, (unsigned long long)cycle, (unsigned long long)e->earliest);
                    return 0;
                }
                return 1;
            }
            if (!floats(code) && !floats(e->code)) {
                if (oe.event_loss) {
                    e->popped = 1;
                    continue;
                }
                if (pass == 0)
                    break;
                *expected = (1u << 31) | ((uint32_t)e->session << 8) | (uint32_t)e->code;
                e->popped = 1;
                oe_error("event %d of session %d read at %llu, expected event %d", code, session,
                         (unsigned long long)cycle, e->code);
                return 0;
            }
        }
        if (pass == 0)
            event_evidence(session, code, cycle);
    }
    if (floats(code)) {
        GROW(oe.floating, oe.floating_capacity, oe.floating_count + 1);
        oe.floating[oe.floating_count++] = word & 0xFFF;
        *expected = word;
        return 1;
    }
    oe_error("event %d of session %d read at %llu, not expected", code, session,
             (unsigned long long)cycle);
    return 0;
}

int sptr_oe_m_events_left(void)
{
    int left = 0, i;

    for (i = oe.event_first; i < oe.event_count; i++)
        left += !oe.events[i].popped;
    return left;
}

void sptr_oe_m_rto(int session, int *least, int *most)
{
    const session_t *s = &oe.session[session & 15];

    *least = s->rto_lo;
    *most = s->rto_hi;
}

/* PARITY */

/* The length word of s_host frame which fails parity: it and every frame queued behind it
   are dropped uncounted. The caller flips the word only once those frames are whole and
   takes no further s_host frame until the drop shows in PARITY, so all of them are held. */
static void host_tx_length_failed(int which, uint64_t cycle)
{
    int index = which - (oe.host_tx_taken - oe.host_tx_count);

    if (index < oe.host_tx_head || index >= oe.host_tx_count) {
        oe_error("parity: s_host frame %d is not waiting (%d taken, %d sent)", which,
                 oe.host_tx_taken, (int)oe.host_tx_sent);
        return;
    }
    oe.host_tx_count = index;
    raise_event(0, EV_PARITY, cycle + 1, NEVER);
}

void sptr_oe_parity(int ram, int session, int which, uint64_t cycle)
{
    session_t *s = &oe.session[session & 15];
    message_t *m = which >= 0 && which < oe.message_count ? &oe.messages[which] : NULL;
    int i;

    advance(cycle);
    switch (ram) {
    case 1:
        if (!m) {
            oe_error("parity: no message %d", which);
        } else if (!m->has_frame) {
            m->parity = 1;
        } else {
            for (i = 0; i < s->segment_count; i++)
                if (s->segments[i].message == which)
                    s->segments[i].parity = 1;
        }
        break;
    case 2:
        s->rx_parity = 1;
        break;
    case 3:
        if (m)
            m->stuck = 1;
        s->parity_from = cycle + 1;
        break;
    case 4:
        oe.host_rx_parity++;
        raise_event(0, EV_PARITY, cycle + 1, NEVER);
        break;
    case 5:
        oe.host_tx_parity++;
        raise_event(0, EV_PARITY, cycle + 1, NEVER);
        break;
    case 6:
        host_tx_length_failed(which, cycle);
        break;
    default:
        oe_error("parity: RAM code %d", ram);
        break;
    }
}
