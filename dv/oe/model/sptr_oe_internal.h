/* Calls between the codec, the venue and the engine model, not seen by the testbench. */
#ifndef SPTR_OE_INTERNAL_H
#define SPTR_OE_INTERNAL_H

#include <stdlib.h>
#include <string.h>

#include "sptr_oe_model.h"

#define OE_MAX_SESSIONS 16
#define OE_FRAME_MAX 1600
#define OE_MSG_MAX 512

/* Sequence comparisons modulo 2^32 */
#define SEQ_LT(a, b) ((int32_t)((uint32_t)(a) - (uint32_t)(b)) < 0)
#define SEQ_LE(a, b) ((int32_t)((uint32_t)(a) - (uint32_t)(b)) <= 0)

/* Grows a zero-filled array to hold at least need elements */
#define GROW(array, capacity, need)                                                          \
    do {                                                                                     \
        if ((need) > (capacity)) {                                                           \
            int grown = (capacity) ? (capacity) : 256;                                       \
            while (grown < (need))                                                           \
                grown *= 2;                                                                  \
            (array) = (__typeof__(array))realloc((array), (size_t)grown * sizeof(*(array))); \
            if (!(array))                                                                    \
                abort();                                                                     \
            memset((array) + (capacity), 0, (size_t)(grown - (capacity)) * sizeof(*(array))); \
            (capacity) = grown;                                                              \
        }                                                                                    \
    } while (0)

/* Venue states */
enum {
    V_CLOSED, V_LISTEN, V_SYN_RECEIVED, V_ESTABLISHED, V_FIN_WAIT_1, V_FIN_WAIT_2, V_CLOSING,
    V_TIME_WAIT, V_CLOSE_WAIT, V_LAST_ACK
};

/* Engine side of a session as the venue addresses it */
typedef struct {
    uint64_t mac;
    uint32_t ip;
    int port;
} oe_endpoint_t;

void oe_error(const char *format, ...) __attribute__((format(printf, 1, 2)));
uint32_t oe_random(void);
int oe_sessions(void);
int oe_engine_mss(void);
void oe_engine_endpoint(int session, oe_endpoint_t *endpoint);

void venue_reset(int sessions, uint32_t seed);
/* A good frame from the engine; returns the session it belongs to, or -1 */
int venue_match(const sptr_oe_hdr_t *hdr);
void venue_take(int session, const sptr_oe_hdr_t *hdr, const uint8_t *payload, int length,
                uint64_t cycle);
/* Next frame for the engine, or 0 */
int venue_next(uint64_t cycle, uint8_t *frame, int *session);
int venue_tx_stream(int session, const uint8_t **bytes);
int venue_rx_stream(int session, const uint8_t **bytes);
int venue_quiet(int session);
/* Impairments of sptr_oe_v_set_impair and drop_next between the venues and the engine */
void venue_to_engine(int session, const uint8_t *frame, int length, int error, uint64_t cycle);
int venue_ready(uint64_t cycle, uint8_t *frame, int *session, int *error);
void venue_from_engine(int session, const uint8_t *frame, int length, uint64_t cycle);
int venue_error_next(int session);

#endif
