#include <stdlib.h>
#include <string.h>

#include "sptr_oe_internal.h"

#define DEFAULT_MSS 536

typedef struct {
    int configured;
    uint64_t mac;
    uint32_t ip;
    int port;
    uint32_t iss;
    int mss;                /* announced in the SYN-ACK */
    int window;             /* asked for */
    int shrink;             /* the right edge may move left */
    int ack_delay;
    int rto_init;
    int rto_max;
    int segment_max;
    int segment_min;
    int error_next;         /* the next frame carries the MAC error flag */
    int close_on_fin;
    int state;
    int synchronized;       /* reached ESTABLISHED at least once */

    /* RECEIVE */
    uint32_t irs;
    uint32_t rcv_nxt;
    uint32_t edge_max;      /* highest right edge ever advertised */
    int edge_valid;
    uint8_t *rx;            /* offset 0 is sequence irs + 1 */
    uint8_t *rx_have;
    int rx_capacity;
    int rx_have_capacity;
    int rx_length;          /* bytes in order */
    int ack_owed;
    uint64_t ack_due;
    int ack_now;

    /* SEND */
    uint32_t snd_una;
    uint32_t snd_nxt;
    uint32_t snd_wnd;
    uint32_t wl1;
    uint32_t wl2;
    int peer_mss;
    uint8_t *tx;            /* offset 0 is sequence iss + 1 */
    int tx_capacity;
    int tx_length;
    int *seg_end;           /* stream offsets where sent segments end, ascending */
    int seg_capacity;
    int seg_count;
    int rtx_walk;
    uint32_t rtx_next;
    int timer_on;
    uint64_t timer_due;
    int probe_now;
    int duplicates;         /* duplicate ACKs in a row */
    int fast_now;
    int rto;
    int close_request;
    int fin_sent;
    uint32_t fin_seq;
    int rst_now;
    uint32_t rst_seq;
    int rst_has_ack;
    int synack_now;
    int silent;
    int probe_quiet;        /* probes are not answered */
    int challenge_owed;     /* RSTs in window and SYNs sent, not yet answered */
    int reset_self;         /* closed by its own RST at rcv_nxt */
    int syn_now;
    int stray_now;          /* a segment that session control drops and answers at once */
    int stray_kind;
    int stray_offset;
    int tx_drawn;           /* stream bytes drawn ahead of tx_length for a stray segment */
    int refuse;             /* how the next SYN is refused, 0 when it is not */
    int answer_now;         /* a SYN-ACK or RST ACK for a SYN not taken yet */
    int answer_rst;
    uint32_t answer_ack;
    int impair[2][SPTR_OE_IMP_KINDS];
    int drop_next[2];
    uint32_t counts[SPTR_OE_VC_COUNT];
} venue_t;

/* A frame between the venue and the engine, held back or waiting for s_mac */
typedef struct {
    int session;
    int length;
    int error;
    uint64_t cycle;
    uint8_t data[OE_FRAME_MAX + 16];
} net_frame_t;

static venue_t venues[OE_MAX_SESSIONS];
static int venue_count;
static int next_session;
static uint16_t venue_ip_id;

/* NETWORK */
static net_frame_t *ready;          /* to the engine, in order */
static int ready_capacity;
static int ready_head;
static int ready_count;
static net_frame_t held[2][OE_MAX_SESSIONS];
static int held_valid[2][OE_MAX_SESSIONS];
static net_frame_t *kept[OE_MAX_SESSIONS];      /* to the venue, until released */
static int kept_capacity[OE_MAX_SESSIONS];
static int kept_count[OE_MAX_SESSIONS];
static int keep_next[OE_MAX_SESSIONS];
static uint32_t net_seed;

#define HOLD_CYCLES 400

static venue_t *venue_at(int session)
{
    if (session < 0 || session >= OE_MAX_SESSIONS)
        return NULL;
    return &venues[session];
}

static void free_venue(venue_t *v)
{
    free(v->rx);
    free(v->rx_have);
    free(v->tx);
    free(v->seg_end);
    memset(v, 0, sizeof(*v));
}

void venue_reset(int sessions, uint32_t seed)
{
    int s;

    for (s = 0; s < OE_MAX_SESSIONS; s++)
        free_venue(&venues[s]);
    venue_count = sessions;
    next_session = 0;
    venue_ip_id = 0;
    free(ready);
    ready = NULL;
    ready_capacity = ready_head = ready_count = 0;
    memset(held_valid, 0, sizeof(held_valid));
    for (s = 0; s < OE_MAX_SESSIONS; s++) {
        free(kept[s]);
        kept[s] = NULL;
        kept_capacity[s] = kept_count[s] = keep_next[s] = 0;
    }
    /* The impairments draw from their own generator, so setting them leaves the venues' data
       and segment sizes as they were for the seed */
    net_seed = (seed ^ 0x9E3779B9u) | 1;
}

static uint32_t net_random(void)
{
    uint32_t x = net_seed;

    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    net_seed = x;
    return x;
}

static int chance(int percent) { return percent > 0 && (int)(net_random() % 100) < percent; }

/* CONFIGURATION */

void sptr_oe_v_config(int session, uint64_t mac, uint32_t ip, int port, uint32_t iss, int mss,
                      int window)
{
    venue_t *v = venue_at(session);

    if (!v) {
        oe_error("venue: session %d out of range", session);
        return;
    }
    free_venue(v);
    v->configured = 1;
    v->mac = mac & 0xFFFFFFFFFFFFull;
    v->ip = ip;
    v->port = port & 0xFFFF;
    v->iss = iss;
    v->mss = mss;
    v->window = window & 0xFFFF;
    v->rto_init = 20000;
    v->rto_max = 200000;
    v->state = V_LISTEN;
}

void sptr_oe_v_set_rcv_window(int session, int window, uint64_t cycle)
{
    venue_t *v = venue_at(session);

    (void)cycle;
    if (!v)
        return;
    v->window = window & 0xFFFF;
    if (v->state != V_LISTEN && v->state != V_CLOSED)
        v->ack_now = 1;
}

void sptr_oe_v_set_impair(int session, int to_engine, int kind, int percent)
{
    venue_t *v = venue_at(session);

    if (!v || kind < 0 || kind >= SPTR_OE_IMP_KINDS || (kind == SPTR_OE_IMP_MAC_ERROR && !to_engine))
        return;
    v->impair[to_engine ? 1 : 0][kind] = percent < 0 ? 0 : percent > 100 ? 100 : percent;
}

void sptr_oe_v_drop_next(int session, int to_engine, int count)
{
    if (venue_at(session))
        venues[session].drop_next[to_engine ? 1 : 0] = count < 0 ? 0 : count;
}

void sptr_oe_v_keep_next(int session, int count)
{
    if (venue_at(session))
        keep_next[session] = count < 0 ? 0 : count;
}

static void deliver(const net_frame_t *f);
static uint64_t to_venue_cycle;

void sptr_oe_v_release(int session, uint64_t cycle)
{
    int i;

    if (!venue_at(session))
        return;
    keep_next[session] = 0;
    to_venue_cycle = cycle;
    for (i = 0; i < kept_count[session]; i++)
        deliver(&kept[session][i]);
    kept_count[session] = 0;
}

void sptr_oe_v_set_silent(int session, int on)
{
    if (venue_at(session))
        venues[session].silent = on;
}

void sptr_oe_v_set_probe_answer(int session, int on)
{
    if (venue_at(session))
        venues[session].probe_quiet = !on;
}

void sptr_oe_v_send_rst(int session, int offset, int with_ack, uint64_t cycle)
{
    venue_t *v = venue_at(session);

    (void)cycle;
    if (!v || !v->synchronized || v->state == V_CLOSED)
        return;
    v->rst_now = 1;
    v->rst_seq = v->snd_nxt + (uint32_t)offset;
    v->rst_has_ack = with_ack != 0;
    if (offset == 0) {
        v->state = V_CLOSED;
        v->reset_self = 1;
        v->timer_on = 0;
    } else {
        v->challenge_owed++;
    }
}

void sptr_oe_v_set_refuse(int session, int mode)
{
    if (venue_at(session))
        venues[session].refuse = mode < 0 || mode > 3 ? 0 : mode;
}

void sptr_oe_v_send_answer(int session, int rst, uint32_t ack, uint64_t cycle)
{
    venue_t *v = venue_at(session);

    (void)cycle;
    if (!v || !v->configured || v->state != V_LISTEN) {
        oe_error("venue %d: an answer ahead of the SYN needs a listening venue", session);
        return;
    }
    v->answer_now = 1;
    v->answer_rst = rst != 0;
    v->answer_ack = ack;
}

void sptr_oe_v_send_syn(int session, uint64_t cycle)
{
    venue_t *v = venue_at(session);

    (void)cycle;
    if (!v || !v->synchronized || v->state == V_CLOSED)
        return;
    v->syn_now = 1;
    v->challenge_owed++;
}

void sptr_oe_v_send_stray(int session, int kind, int offset, uint64_t cycle)
{
    venue_t *v = venue_at(session);

    (void)cycle;
    if (!v || !v->synchronized || v->state == V_CLOSED || kind < 0 ||
        kind >= SPTR_OE_STRAY_KINDS) {
        oe_error("venue %d: no stray segment of kind %d in state %d", session, kind,
                 v ? v->state : -1);
        return;
    }
    if (kind == SPTR_OE_STRAY_FIN_AGAIN && !v->fin_sent) {
        oe_error("venue %d: no FIN to send again", session);
        return;
    }
    v->stray_now = 1;
    v->stray_kind = kind;
    v->stray_offset = offset;
    if (kind == SPTR_OE_STRAY_RST_IN_WINDOW)
        v->challenge_owed++;
}

void sptr_oe_v_set_ack_delay(int session, int cycles)
{
    if (venue_at(session))
        venues[session].ack_delay = cycles;
}

void sptr_oe_v_set_rto(int session, int cycles, int max_cycles)
{
    if (venue_at(session)) {
        venues[session].rto_init = cycles;
        venues[session].rto_max = max_cycles;
    }
}

void sptr_oe_v_set_segment_min(int session, int bytes)
{
    if (venue_at(session))
        venues[session].segment_min = bytes;
}

void sptr_oe_v_rx_error_next(int session)
{
    if (venue_at(session))
        venues[session].error_next = 1;
}

int venue_error_next(int session)
{
    int error = venues[session].error_next;

    venues[session].error_next = 0;
    return error;
}

void sptr_oe_v_set_shrink(int session, int on)
{
    if (venue_at(session))
        venues[session].shrink = on;
}

void sptr_oe_v_set_segment_max(int session, int bytes)
{
    if (venue_at(session))
        venues[session].segment_max = bytes;
}

void sptr_oe_v_set_close_on_fin(int session, int on)
{
    if (venue_at(session))
        venues[session].close_on_fin = on;
}

void sptr_oe_v_send(int session, int bytes, uint64_t cycle)
{
    venue_t *v = venue_at(session);
    int i;

    (void)cycle;
    if (!v || bytes <= 0)
        return;
    GROW(v->tx, v->tx_capacity, v->tx_length + bytes);
    for (i = 0; i < bytes; i++)
        if (v->tx_length + i >= v->tx_drawn)
            v->tx[v->tx_length + i] = (uint8_t)oe_random();
    v->tx_length += bytes;
}

void sptr_oe_v_close(int session, uint64_t cycle)
{
    (void)cycle;
    if (venue_at(session))
        venues[session].close_request = 1;
}

void sptr_oe_v_abort(int session, uint64_t cycle)
{
    venue_t *v = venue_at(session);

    (void)cycle;
    if (!v || v->state == V_LISTEN || v->state == V_CLOSED)
        return;
    v->rst_now = 1;
    v->rst_seq = v->snd_nxt;
    v->rst_has_ack = 0;
    v->state = V_CLOSED;
}

/* READ-BACK */

int sptr_oe_v_state(int session) { return venue_at(session) ? venues[session].state : -1; }

int sptr_oe_v_rx_length(int session) { return venue_at(session) ? venues[session].rx_length : 0; }

int sptr_oe_v_rx_byte(int session, int offset)
{
    venue_t *v = venue_at(session);

    if (!v || offset < 0 || offset >= v->rx_length)
        return -1;
    return v->rx[offset];
}

int sptr_oe_v_tx_length(int session) { return venue_at(session) ? venues[session].tx_length : 0; }

int sptr_oe_v_tx_acked(int session)
{
    venue_t *v = venue_at(session);
    int acked;

    if (!v || !v->synchronized)
        return 0;
    acked = (int)(v->snd_una - v->iss - 1);
    return acked > v->tx_length ? v->tx_length : acked;
}

uint32_t sptr_oe_v_count(int session, int kind)
{
    if (!venue_at(session) || kind < 0 || kind >= SPTR_OE_VC_COUNT)
        return 0;
    return venues[session].counts[kind];
}

int venue_tx_stream(int session, const uint8_t **bytes)
{
    *bytes = venues[session].tx;
    return venues[session].tx_length;
}

int venue_rx_stream(int session, const uint8_t **bytes)
{
    *bytes = venues[session].rx;
    return venues[session].rx_length;
}

int venue_quiet(int session)
{
    venue_t *v = &venues[session];

    return v->snd_una == v->snd_nxt && !v->ack_owed && !v->ack_now && !v->rst_now &&
           !v->synack_now && !v->stray_now && !v->answer_now;
}

int venue_match(const sptr_oe_hdr_t *hdr)
{
    int s;
    oe_endpoint_t engine;

    for (s = 0; s < venue_count; s++) {
        venue_t *v = &venues[s];

        if (!v->configured)
            continue;
        oe_engine_endpoint(s, &engine);
        if (hdr->dst_ip == v->ip && hdr->dst_port == v->port && hdr->src_ip == engine.ip &&
            hdr->src_port == engine.port)
            return s;
    }
    return -1;
}

/* RECEIVE */

/* RFC 9293 3.8.6: unless shrinking is allowed, the window closes only as data fills it */
static uint32_t advertised(const venue_t *v)
{
    uint32_t window = (uint32_t)v->window;

    if (!v->shrink && v->edge_valid && SEQ_LT(v->rcv_nxt + window, v->edge_max))
        window = v->edge_max - v->rcv_nxt;
    return window > 0xFFFF ? 0xFFFF : window;
}

static int synchronized(const venue_t *v)
{
    return v->state != V_CLOSED && v->state != V_LISTEN && v->state != V_SYN_RECEIVED;
}

static void owe_ack(venue_t *v, uint64_t cycle, int at_once)
{
    if (at_once || v->ack_delay == 0) {
        v->ack_now = 1;
        return;
    }
    if (!v->ack_owed) {
        v->ack_owed = 1;
        v->ack_due = cycle + (uint64_t)v->ack_delay;
    }
}

static int acceptable(const venue_t *v, uint32_t seq, int length)
{
    uint32_t window = advertised(v);

    if (length == 0)
        return window == 0 ? seq == v->rcv_nxt
                           : SEQ_LE(v->rcv_nxt, seq) && SEQ_LT(seq, v->rcv_nxt + window);
    if (window == 0)
        return 0;
    return (SEQ_LE(v->rcv_nxt, seq) && SEQ_LT(seq, v->rcv_nxt + window)) ||
           (SEQ_LE(v->rcv_nxt, seq + (uint32_t)length - 1) &&
            SEQ_LT(seq + (uint32_t)length - 1, v->rcv_nxt + window));
}

/* Every byte is compared with any copy already held, whether the segment is then taken or not,
   so that a sequence number reused for other bytes shows at once. */
static void compare_held(venue_t *v, int session, uint32_t seq, const uint8_t *payload,
                         int length)
{
    int i;

    for (i = 0; i < length; i++) {
        int32_t offset = (int32_t)(seq + (uint32_t)i - v->irs - 1);

        if (offset < 0)
            continue;
        if (offset < v->rx_length || (offset < v->rx_have_capacity && v->rx_have[offset])) {
            if (v->rx[offset] != payload[i]) {
                oe_error("venue %d: byte at sequence %u is 0x%02x, earlier copy 0x%02x", session,
                         seq + (uint32_t)i, payload[i], v->rx[offset]);
                return;
            }
            v->counts[SPTR_OE_VC_DUP_BYTES]++;
        }
    }
}

static void store(venue_t *v, uint32_t seq, const uint8_t *payload, int length)
{
    int i;

    for (i = 0; i < length; i++) {
        uint32_t at = seq + (uint32_t)i;
        int32_t offset = (int32_t)(at - v->irs - 1);

        if (offset < v->rx_length || !SEQ_LT(at, v->rcv_nxt + advertised(v)))
            continue;
        GROW(v->rx, v->rx_capacity, offset + 1);
        GROW(v->rx_have, v->rx_have_capacity, offset + 1);
        v->rx[offset] = payload[i];
        v->rx_have[offset] = 1;
    }
    while (v->rx_length < v->rx_have_capacity && v->rx_have[v->rx_length])
        v->rx_length++;
    v->rcv_nxt = v->irs + 1 + (uint32_t)v->rx_length;
}

static void check_window_edge(venue_t *v, int session, uint32_t seq, int length)
{
    if (length > 0 && v->edge_valid && SEQ_LT(v->edge_max, seq + (uint32_t)length)) {
        oe_error("venue %d: segment %u+%d beyond every window advertised (edge %u)", session, seq,
                 length, v->edge_max);
    }
    if (length > v->mss)
        oe_error("venue %d: segment of %d bytes above the MSS %d", session, length, v->mss);
}

static void take_ack(venue_t *v, int session, const sptr_oe_hdr_t *hdr, int length,
                     uint64_t cycle)
{
    uint32_t ack = hdr->ack;

    if (SEQ_LT(v->snd_una, ack) && SEQ_LE(ack, v->snd_nxt)) {
        int32_t acked = (int32_t)(ack - v->iss - 1);
        int keep = 0, i;

        v->snd_una = ack;
        for (i = 0; i < v->seg_count; i++)
            if (v->seg_end[i] > acked)
                v->seg_end[keep++] = v->seg_end[i];
        v->seg_count = keep;
        if (v->rtx_walk && SEQ_LT(v->rtx_next, ack))
            v->rtx_next = ack;
        v->rto = v->rto_init;
        v->timer_on = v->snd_una != v->snd_nxt;
        v->timer_due = cycle + (uint64_t)v->rto;
        v->duplicates = 0;
    } else if (SEQ_LT(v->snd_nxt, ack)) {
        oe_error("venue %d: ACK %u of bytes never sent (snd_nxt %u)", session, ack, v->snd_nxt);
        v->ack_now = 1;
        return;
    } else if (ack == v->snd_una && v->snd_una != v->snd_nxt && length == 0 &&
               hdr->window == v->snd_wnd && ++v->duplicates == 3) {
        v->fast_now = 1;
        v->counts[SPTR_OE_VC_FAST_RETRANSMITS]++;
    }
    if (SEQ_LT(v->wl1, hdr->seq) || (v->wl1 == hdr->seq && SEQ_LE(v->wl2, ack))) {
        v->snd_wnd = hdr->window;
        v->wl1 = hdr->seq;
        v->wl2 = ack;
    }
}

static void take_fin_ack(venue_t *v)
{
    if (!v->fin_sent || !SEQ_LT(v->fin_seq, v->snd_una))
        return;
    if (v->state == V_FIN_WAIT_1)
        v->state = V_FIN_WAIT_2;
    else if (v->state == V_CLOSING)
        v->state = V_TIME_WAIT;
    else if (v->state == V_LAST_ACK)
        v->state = V_CLOSED;
}

void venue_take(int session, const sptr_oe_hdr_t *hdr, const uint8_t *payload, int length,
                uint64_t cycle)
{
    venue_t *v = &venues[session];
    int syn = (hdr->flags & SPTR_OE_SYN) != 0;
    int fin = (hdr->flags & SPTR_OE_FIN) != 0;
    int seg_length = length + syn + fin;
    uint32_t data_seq = hdr->seq + (uint32_t)syn;

    v->counts[SPTR_OE_VC_SEGMENTS_IN]++;
    if (fin)
        v->counts[SPTR_OE_VC_FINS]++;
    if (syn)
        v->counts[SPTR_OE_VC_SYNS]++;
    if (v->challenge_owed && hdr->flags == SPTR_OE_ACK && length == 0) {
        v->challenge_owed--;
        v->counts[SPTR_OE_VC_CHALLENGES]++;
    }

    if (v->state == V_CLOSED) {
        /* Frames the engine launched before our RST reached it are still in flight */
        if (!v->reset_self)
            oe_error("venue %d: segment in CLOSED (flags 0x%02x)", session, hdr->flags);
        return;
    }

    if (v->state == V_LISTEN) {
        if (hdr->flags & SPTR_OE_RST)
            return;
        if (hdr->flags & SPTR_OE_ACK) {
            oe_error("venue %d: ACK in LISTEN", session);
            v->rst_now = 1;
            v->rst_seq = hdr->ack;
            v->rst_has_ack = 0;
            return;
        }
        if (!syn) {
            oe_error("venue %d: segment without SYN in LISTEN", session);
            return;
        }
        if (length)
            oe_error("venue %d: SYN carries %d bytes", session, length);
        if (v->refuse) {
            /* Refused with an RST, once: 1 RST ACK for the SYN, 2 with a wrong ACK number,
               3 without the ACK flag; the venue goes on listening */
            v->rst_now = 1;
            v->rst_seq = 0;
            v->rst_has_ack = v->refuse != 3;
            v->rcv_nxt = hdr->seq + (v->refuse == 2 ? 2u : 1u);
            v->refuse = 0;
            return;
        }
        v->edge_valid = 0;
        v->irs = hdr->seq;
        v->rcv_nxt = hdr->seq + 1;
        v->peer_mss = hdr->mss >= 0 ? hdr->mss : DEFAULT_MSS;
        v->snd_una = v->iss;
        v->snd_nxt = v->iss + 1;
        v->snd_wnd = hdr->window;
        v->wl1 = hdr->seq;
        v->wl2 = v->iss;
        v->rto = v->rto_init;
        v->state = V_SYN_RECEIVED;
        v->synack_now = 1;
        return;
    }

    if (v->state == V_SYN_RECEIVED && syn && !(hdr->flags & SPTR_OE_ACK) && hdr->seq == v->irs) {
        v->synack_now = 1;
        return;
    }

    compare_held(v, session, data_seq, payload, length);
    check_window_edge(v, session, data_seq, length);

    if (!acceptable(v, hdr->seq, seg_length)) {
        /* RFC 9293 3.10.7.4: with the window at zero, valid ACKs are still taken */
        if (advertised(v) == 0 && (hdr->flags & SPTR_OE_ACK) && !(hdr->flags & SPTR_OE_RST) &&
            v->state != V_SYN_RECEIVED) {
            take_ack(v, session, hdr, length, cycle);
            take_fin_ack(v);
        }
        if (SEQ_LT(v->rcv_nxt, hdr->seq))
            v->counts[SPTR_OE_VC_GAPS]++;
        if (seg_length > 0)
            v->counts[SPTR_OE_VC_OUT_OF_WINDOW]++;
        if (!(hdr->flags & SPTR_OE_RST)) {
            int probe = length == 0 && !syn && !fin && hdr->seq == v->rcv_nxt - 1;

            if (probe)
                v->counts[SPTR_OE_VC_PROBES_SEEN]++;
            if (probe && v->probe_quiet)
                return;
            if (probe && advertised(v) == 0)
                v->counts[SPTR_OE_VC_PROBES]++;
            v->ack_now = 1;
        }
        return;
    }

    /* RFC 5961: only an RST exactly at rcv_nxt resets */
    if (hdr->flags & SPTR_OE_RST) {
        v->counts[SPTR_OE_VC_RESETS]++;
        if (hdr->seq == v->rcv_nxt) {
            v->state = V_CLOSED;
            v->timer_on = 0;
        } else {
            v->ack_now = 1;
        }
        return;
    }
    if (syn) {
        oe_error("venue %d: SYN in a synchronized state", session);
        v->ack_now = 1;
        return;
    }
    if (!(hdr->flags & SPTR_OE_ACK)) {
        oe_error("venue %d: segment without ACK", session);
        return;
    }

    if (v->state == V_SYN_RECEIVED) {
        if (!(SEQ_LT(v->snd_una, hdr->ack) && SEQ_LE(hdr->ack, v->snd_nxt))) {
            oe_error("venue %d: ACK %u does not acknowledge the SYN-ACK", session, hdr->ack);
            v->rst_now = 1;
            v->rst_seq = hdr->ack;
            v->rst_has_ack = 0;
            return;
        }
        v->state = V_ESTABLISHED;
        v->synchronized = 1;
        v->snd_una = hdr->ack;
        v->snd_wnd = hdr->window;
        v->wl1 = hdr->seq;
        v->wl2 = hdr->ack;
        v->timer_on = 0;
    } else {
        take_ack(v, session, hdr, length, cycle);
        take_fin_ack(v);
    }

    if (length > 0) {
        if (v->state != V_ESTABLISHED && v->state != V_FIN_WAIT_1 && v->state != V_FIN_WAIT_2) {
            oe_error("venue %d: data after the engine's FIN", session);
        } else {
            int in_order = SEQ_LE(data_seq, v->rcv_nxt);

            if (!in_order)
                v->counts[SPTR_OE_VC_GAPS]++;
            store(v, data_seq, payload, length);
            owe_ack(v, cycle, !in_order);
        }
    }

    if (fin && hdr->seq + (uint32_t)length == v->rcv_nxt) {
        v->rcv_nxt++;
        v->ack_now = 1;
        if (v->state == V_ESTABLISHED) {
            v->state = V_CLOSE_WAIT;
            if (v->close_on_fin)
                v->close_request = 1;
        } else if (v->state == V_FIN_WAIT_1) {
            v->state = V_CLOSING;
        } else if (v->state == V_FIN_WAIT_2) {
            v->state = V_TIME_WAIT;
        }
    }
}

/* SEND */

static void timers(venue_t *v, uint64_t cycle)
{
    if (v->ack_owed && cycle >= v->ack_due) {
        v->ack_owed = 0;
        v->ack_now = 1;
    }
    if (!v->timer_on || cycle < v->timer_due)
        return;
    if (v->state == V_SYN_RECEIVED) {
        v->synack_now = 1;
    } else if (v->snd_una != v->snd_nxt) {
        v->rtx_walk = 1;
        v->rtx_next = v->snd_una;
    } else if (v->snd_wnd == 0 && (int32_t)(v->snd_nxt - v->iss - 1) < v->tx_length) {
        v->probe_now = 1;
    } else {
        v->timer_on = 0;
        return;
    }
    v->rto = v->rto * 2 > v->rto_max ? v->rto_max : v->rto * 2;
    v->timer_due = cycle + (uint64_t)v->rto;
}

static void header(venue_t *v, sptr_oe_hdr_t *hdr, uint32_t seq, int flags, int with_mss)
{
    oe_endpoint_t engine;
    int session = (int)(v - venues);

    oe_engine_endpoint(session, &engine);
    memset(hdr, 0, sizeof(*hdr));
    hdr->dst_mac = engine.mac;
    hdr->src_mac = v->mac;
    hdr->ethertype = 0x0800;
    hdr->ip_id = venue_ip_id++;
    hdr->ip_frag = 0x4000;
    hdr->ttl = 64;
    hdr->protocol = 6;
    hdr->src_ip = v->ip;
    hdr->dst_ip = engine.ip;
    hdr->src_port = (uint16_t)v->port;
    hdr->dst_port = (uint16_t)engine.port;
    hdr->seq = seq;
    hdr->flags = (uint8_t)flags;
    hdr->mss = with_mss ? v->mss : -1;
    v->counts[SPTR_OE_VC_SEGMENTS_OUT]++;
}

static int build(venue_t *v, uint8_t *frame, uint32_t seq, int flags, const uint8_t *payload,
                 int length, int with_mss)
{
    sptr_oe_hdr_t hdr;

    header(v, &hdr, seq, flags, with_mss);
    if (flags & SPTR_OE_ACK) {
        uint32_t window = advertised(v);
        uint32_t edge = v->rcv_nxt + window;

        hdr.ack = v->rcv_nxt;
        hdr.window = (uint16_t)window;
        if (!v->edge_valid || SEQ_LT(v->edge_max, edge))
            v->edge_max = edge;
        v->edge_valid = 1;
        v->ack_owed = 0;
        v->ack_now = 0;
    }
    return sptr_oe_p_encode(&hdr, payload, length, frame);
}

/* The stray segment from the venue's state as it leaves. It leaves any ACK the venue owes still
   owed, because the engine drops it. Payload comes from the venue's own stream, drawn ahead
   where the venue has not queued it yet, so a later copy of those bytes is the same. */
static int build_stray(venue_t *v, uint8_t *frame)
{
    sptr_oe_hdr_t hdr;
    int32_t sent = (int32_t)(v->snd_nxt - v->iss - 1) - v->fin_sent;
    int32_t from = 0;
    int length = 0, flags = SPTR_OE_ACK, i;
    uint32_t seq = v->snd_nxt, ack = v->rcv_nxt;

    switch (v->stray_kind) {
    case SPTR_OE_STRAY_ACK_AHEAD:
        ack = v->rcv_nxt + (uint32_t)v->stray_offset;
        break;
    case SPTR_OE_STRAY_DATA_AHEAD:
        from = sent + v->stray_offset;
        length = SPTR_OE_STRAY_BYTES;
        break;
    case SPTR_OE_STRAY_RST_IN_WINDOW:
        seq = v->snd_nxt + (uint32_t)v->stray_offset;
        flags = SPTR_OE_RST | SPTR_OE_ACK;
        break;
    case SPTR_OE_STRAY_FIN_AGAIN:
        seq = v->fin_seq;
        flags = SPTR_OE_FIN | SPTR_OE_ACK;
        break;
    default:
        length = sent < SPTR_OE_STRAY_BYTES ? sent : SPTR_OE_STRAY_BYTES;
        from = sent - length;
        if (!length)
            oe_error("venue %d: no data sent to repeat", (int)(v - venues));
        break;
    }
    if (length) {
        GROW(v->tx, v->tx_capacity, from + length);
        for (i = v->tx_drawn > v->tx_length ? v->tx_drawn : v->tx_length; i < from + length; i++)
            v->tx[i] = (uint8_t)oe_random();
        if (from + length > v->tx_drawn)
            v->tx_drawn = from + length;
        seq = v->iss + 1 + (uint32_t)from;
        flags |= SPTR_OE_PSH;
    }
    header(v, &hdr, seq, flags, 0);
    hdr.ack = ack;
    hdr.window = (uint16_t)advertised(v);
    return sptr_oe_p_encode(&hdr, length ? v->tx + from : NULL, length, frame);
}

/* The answer to a SYN that has not arrived: the venue stays in LISTEN, so the SYN that
   follows is answered as usual, with the same ISS */
static int build_answer(venue_t *v, uint8_t *frame)
{
    sptr_oe_hdr_t hdr;

    if (v->answer_rst)
        header(v, &hdr, 0, SPTR_OE_RST | SPTR_OE_ACK, 0);
    else
        header(v, &hdr, v->iss, SPTR_OE_SYN | SPTR_OE_ACK, 1);
    hdr.ack = v->answer_ack;
    hdr.window = v->answer_rst ? 0 : (uint16_t)v->window;
    return sptr_oe_p_encode(&hdr, NULL, 0, frame);
}

static int segment_limit(const venue_t *v)
{
    int limit = v->peer_mss;

    if (v->segment_max > 0 && v->segment_max < limit)
        limit = v->segment_max;
    return limit > 0 ? limit : 1;
}

static void arm(venue_t *v, uint64_t cycle)
{
    if (!v->timer_on) {
        v->timer_on = 1;
        v->timer_due = cycle + (uint64_t)v->rto;
    }
}

static int send_one(venue_t *v, uint64_t cycle, uint8_t *frame)
{
    int sending = v->state == V_ESTABLISHED || v->state == V_CLOSE_WAIT;
    int32_t sent = (int32_t)(v->snd_nxt - v->iss - 1);

    if (v->stray_now) {
        v->stray_now = 0;
        return build_stray(v, frame);
    }
    if (v->answer_now) {
        v->answer_now = 0;
        return build_answer(v, frame);
    }
    if (v->rst_now) {
        v->rst_now = 0;
        return build(v, frame, v->rst_seq, SPTR_OE_RST | (v->rst_has_ack ? SPTR_OE_ACK : 0),
                     NULL, 0, 0);
    }
    if (v->syn_now) {
        v->syn_now = 0;
        return build(v, frame, v->snd_nxt, SPTR_OE_SYN, NULL, 0, 1);
    }
    if (v->synack_now && v->state == V_SYN_RECEIVED) {
        v->synack_now = 0;
        arm(v, cycle);
        return build(v, frame, v->iss, SPTR_OE_SYN | SPTR_OE_ACK, NULL, 0, 1);
    }

    /* Fast retransmission of the oldest segment on the third duplicate ACK */
    if (v->fast_now) {
        int32_t from = (int32_t)(v->snd_una - v->iss - 1);

        v->fast_now = 0;
        if (v->seg_count > 0 && from < v->seg_end[0] && from < v->tx_length) {
            v->counts[SPTR_OE_VC_RETRANSMITS]++;
            return build(v, frame, v->snd_una, SPTR_OE_ACK | SPTR_OE_PSH, v->tx + from,
                         v->seg_end[0] - from, 0);
        }
    }

    /* Go-back walk after a timeout, each segment as first cut */
    if (v->rtx_walk) {
        int32_t from = (int32_t)(v->rtx_next - v->iss - 1);
        int i;

        for (i = 0; i < v->seg_count && v->seg_end[i] <= from; i++)
            ;
        if (i < v->seg_count && from < sent && from < v->tx_length) {
            int end = v->seg_end[i];

            v->rtx_next = v->iss + 1 + (uint32_t)end;
            v->counts[SPTR_OE_VC_RETRANSMITS]++;
            if (end >= sent)
                v->rtx_walk = 0;
            return build(v, frame, v->iss + 1 + (uint32_t)from, SPTR_OE_ACK | SPTR_OE_PSH,
                         v->tx + from, end - from, 0);
        }
        v->rtx_walk = 0;
        if (v->fin_sent && SEQ_LE(v->snd_una, v->fin_seq))
            return build(v, frame, v->fin_seq, SPTR_OE_FIN | SPTR_OE_ACK, NULL, 0, 0);
    }

    if (sending && sent < v->tx_length) {
        int32_t room = (int32_t)(v->snd_una + v->snd_wnd - v->snd_nxt);
        int size = v->tx_length - sent;
        int limit = segment_limit(v);

        /* A closed window is probed with one byte once the timer expires */
        if (room <= 0 && v->probe_now)
            room = 1;
        v->probe_now = 0;
        if (room > 0) {
            if (size > limit)
                size = limit;
            if (size > room)
                size = room;
            if (v->segment_min > 0 && v->segment_min < size)
                size = v->segment_min + (int)(oe_random() % (uint32_t)(size - v->segment_min + 1));
            else
                size = 1 + (int)(oe_random() % (uint32_t)size);
            GROW(v->seg_end, v->seg_capacity, v->seg_count + 1);
            v->seg_end[v->seg_count++] = sent + size;
            v->snd_nxt += (uint32_t)size;
            arm(v, cycle);
            return build(v, frame, v->iss + 1 + (uint32_t)sent, SPTR_OE_ACK | SPTR_OE_PSH,
                         v->tx + sent, size, 0);
        }
        arm(v, cycle);
    }

    if (sending && v->close_request && !v->fin_sent && sent >= v->tx_length) {
        v->fin_sent = 1;
        v->fin_seq = v->snd_nxt;
        v->snd_nxt++;
        v->state = v->state == V_ESTABLISHED ? V_FIN_WAIT_1 : V_LAST_ACK;
        arm(v, cycle);
        return build(v, frame, v->fin_seq, SPTR_OE_FIN | SPTR_OE_ACK, NULL, 0, 0);
    }

    if (v->ack_now && synchronized(v))
        return build(v, frame, v->snd_nxt, SPTR_OE_ACK, NULL, 0, 0);
    return 0;
}

int venue_next(uint64_t cycle, uint8_t *frame, int *session)
{
    int i;

    for (i = 0; i < venue_count; i++)
        if (venues[i].configured && !venues[i].silent)
            timers(&venues[i], cycle);
    for (i = 0; i < venue_count; i++) {
        int s = (next_session + i) % venue_count;
        int length;

        if (!venues[s].configured || venues[s].silent)
            continue;
        length = send_one(&venues[s], cycle, frame);
        if (length) {
            next_session = (s + 1) % venue_count;
            *session = s;
            return length;
        }
    }
    return 0;
}

/* IMPAIRMENTS */

static void push_ready(const net_frame_t *f)
{
    if (ready_head > 0 && ready_head == ready_count)
        ready_head = ready_count = 0;
    GROW(ready, ready_capacity, ready_count + 1);
    ready[ready_count++] = *f;
}

/* Flips one bit of the TCP header or payload, so that the TCP checksum fails */
static void corrupt(uint8_t *frame, int length)
{
    int at;

    if (length <= 34)
        return;
    at = 34 + (int)(net_random() % (uint32_t)(length - 34));
    if (at >= 50 && at < 52)
        at = 34;
    frame[at] ^= (uint8_t)(1u << (net_random() % 8));
}

/* Applies a session's impairments in one direction: 0, 1 or 2 frames come out through emit,
   and a frame held back for reordering leaves behind the session's next one */
static void impair(int direction, net_frame_t *f, void (*emit)(const net_frame_t *))
{
    venue_t *v = &venues[f->session];
    int *rate = v->impair[direction];
    int copies = 1, i;

    if (v->drop_next[direction] > 0) {
        v->drop_next[direction]--;
        v->counts[SPTR_OE_VC_LOST]++;
        return;
    }
    if (!direction && keep_next[f->session] > 0) {
        keep_next[f->session]--;
        GROW(kept[f->session], kept_capacity[f->session], kept_count[f->session] + 1);
        kept[f->session][kept_count[f->session]++] = *f;
        return;
    }
    if (chance(rate[SPTR_OE_IMP_LOSS])) {
        v->counts[SPTR_OE_VC_LOST]++;
        return;
    }
    if (chance(rate[SPTR_OE_IMP_CORRUPT]))
        corrupt(f->data, f->length);
    if (direction && chance(rate[SPTR_OE_IMP_MAC_ERROR]))
        f->error = 1;
    if (chance(rate[SPTR_OE_IMP_DUPLICATE]))
        copies = 2;
    if (!held_valid[direction][f->session] && chance(rate[SPTR_OE_IMP_REORDER])) {
        held[direction][f->session] = *f;
        held_valid[direction][f->session] = 1;
        return;
    }
    for (i = 0; i < copies; i++)
        emit(f);
    if (held_valid[direction][f->session]) {
        held_valid[direction][f->session] = 0;
        emit(&held[direction][f->session]);
    }
}

void venue_to_engine(int session, const uint8_t *frame, int length, int error, uint64_t cycle)
{
    net_frame_t f;

    f.session = session;
    f.length = length;
    f.error = error;
    f.cycle = cycle;
    memcpy(f.data, frame, (size_t)length);
    impair(1, &f, push_ready);
}

/* Next frame for s_mac, or 0; frames held back too long are let go */
int venue_ready(uint64_t cycle, uint8_t *frame, int *session, int *error)
{
    int s;

    if (ready_head >= ready_count) {
        for (s = 0; s < OE_MAX_SESSIONS; s++) {
            if (held_valid[1][s] && held[1][s].cycle + HOLD_CYCLES <= cycle) {
                held_valid[1][s] = 0;
                push_ready(&held[1][s]);
            }
        }
    }
    if (ready_head >= ready_count)
        return 0;
    *session = ready[ready_head].session;
    *error = ready[ready_head].error;
    memcpy(frame, ready[ready_head].data, (size_t)ready[ready_head].length);
    return ready[ready_head++].length;
}

static void deliver(const net_frame_t *f)
{
    sptr_oe_hdr_t hdr;
    int offset, length;

    if (venues[f->session].silent)
        return;
    if (sptr_oe_p_decode(f->data, f->length, &hdr, &offset, &length) != SPTR_OE_P_OK ||
        venue_match(&hdr) != f->session)
        return;
    venue_take(f->session, &hdr, f->data + offset, length, to_venue_cycle);
}

void venue_from_engine(int session, const uint8_t *frame, int length, uint64_t cycle)
{
    net_frame_t f;
    int s;

    to_venue_cycle = cycle;
    for (s = 0; s < OE_MAX_SESSIONS; s++) {
        if (held_valid[0][s] && held[0][s].cycle + HOLD_CYCLES <= cycle) {
            held_valid[0][s] = 0;
            deliver(&held[0][s]);
        }
    }
    f.session = session;
    f.length = length;
    f.error = 0;
    f.cycle = cycle;
    memcpy(f.data, frame, (size_t)length);
    impair(0, &f, deliver);
}
