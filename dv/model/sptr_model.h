/* Transaction-level reference model of the gate, called from the testbench over DPI-C. */
#ifndef SPTR_MODEL_H
#define SPTR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Calendar: date words are year << 16 | month << 8 | day. */
int sptr_m_date_ok(uint32_t date);
int sptr_m_day_number(uint32_t date);     /* days since 1900-01-01, negative before it */
int sptr_m_weekday(uint32_t date);        /* 0 Monday to 6 Sunday */
void sptr_m_coupon_dates(uint32_t settle, uint32_t maturity, int freq_code, int eom,
                         uint32_t *prev, uint32_t *next);
void sptr_m_day_count(int conv, int freq_code, uint32_t start, uint32_t settle,
                      uint32_t prev, uint32_t next, int *n, int *d);

/* Amounts in cents, by exact wide arithmetic. */
void sptr_m_amounts(uint64_t qty, uint32_t price, uint32_t coupon, int n, int d,
                    uint64_t *principal, uint64_t *accrued);

/* CRC-32 of IEEE 802.3 over bytes 0 to 59 of an order given as 8 beats. */
uint32_t sptr_m_crc32_order(uint64_t b0, uint64_t b1, uint64_t b2, uint64_t b3,
                            uint64_t b4, uint64_t b5, uint64_t b6, uint64_t b7);
uint32_t sptr_m_crc32_bytes(const uint8_t *buf, int len);

/* State. Table sizes are 2^AW entries. */
void sptr_m_reset(int instr_aw, int acct_aw, int issuer_aw);
void sptr_m_set_kill(int on);
void sptr_m_set_busdate(uint32_t date);
void sptr_m_set_seq_last(uint32_t seq);
uint32_t sptr_m_get_seq_last(void);

/* Tables: table 0 instrument, 1 account, 2 issuer; staging words as in the register map. */
void sptr_m_stage_word(int table, int word, uint32_t value);
void sptr_m_commit(int table, int index, int bad_parity);
void sptr_m_readback(int table, int index, int word, uint32_t *value, int *perr);

/* Exposure access: op 0 read, 1 set, 2 adjust; target 0 account, 1 issuer. */
void sptr_m_xacc(int op, int target, int index, uint64_t a, uint64_t b, int bad_parity,
                 uint64_t *ra, uint64_t *rb, int *perr);
void sptr_m_inject_bucket(void);
void sptr_m_inject_bucket_withdraw(void); /* a write of zero to INJECT bit 5 before it is taken */
void sptr_m_bucket(int acct, int *level, uint64_t *last_tick, int *perr);

/* Messages: every beat in order, then the end with the tick of its job cycle. The expected
   output is a pass (the stored beats) or a record given as four 64-bit words, bytes 0-7 first. */
void sptr_m_msg_beat(uint64_t data, int keep, int last);
void sptr_m_msg_end(uint64_t tick, int *is_pass, uint64_t *r0, uint64_t *r1, uint64_t *r2,
                    uint64_t *r3);
int sptr_m_msg_count(void);

/* Running sums, for the invariant checks after each pass. */
uint64_t sptr_m_acct_open(int acct, int sell);
uint64_t sptr_m_issuer_open(int issuer);

/* Gate-X: reset with 2^handle_aw handles. Table 6 of the table calls is the open-order table
   (staging words 0 to 5); targets 2 (reservation) and 3 (filled net) extend the exposure
   access. A pass takes the head of the free list; its stamped beats follow sptr_m_msg_end. */
void sptr_m_reset_x(int instr_aw, int acct_aw, int issuer_aw, int handle_aw);
int sptr_m_last_handle(void);               /* handle of the last message, -1 unless it passed */
uint64_t sptr_m_pass_beat(int index);       /* beat of the last pass as sent */
int sptr_m_order_flip(int ingress);         /* other side of the closing-report window */

/* Releases and decisions. An order passes only because of a release when it passes its limit
   compares and would fail them with the releases to its account side and issuer since their
   last compare added back. For an order rejected at those compares, sptr_m_order_window gives
   the other reasons it could have had with the releases of the first k classified reports seen,
   and sptr_m_order_window_take decides it again with one of them. */
uint32_t sptr_m_order_window(int reports);
int sptr_m_order_window_take(int ingress, int reason);
uint32_t sptr_m_release_passes(void);
uint32_t sptr_m_limit_compares(void);

/* Reports: every beat, then the classification at the report's open-order stage, then, in
   order, the exposure stage of each report that applies. Both return the outcome code;
   classify returns -1 for a report that waits for its exposure stage. */
void sptr_m_rpt_beat(uint64_t data, int keep, int last);
int sptr_m_rpt_classify(void);
int sptr_m_rpt_apply(void);
int sptr_m_rpt_pending(void);

void sptr_m_inject_free(void);
void sptr_m_rsv(int handle, uint64_t *value, int *perr);
void sptr_m_fnet(int acct, uint64_t *value, int *perr);   /* signed value as 64 bits */
int sptr_m_free_count(void);
int sptr_m_free_handle(int position);       /* from the head, -1 past the tail */
int sptr_m_free_bad(int position);
int sptr_m_lost(void);
int sptr_m_lost_position(void);             /* list RAM position of the last corrupt head taken */
int sptr_m_free_overflow(void);
uint32_t sptr_m_xcount(int outcome);

#ifdef __cplusplus
}
#endif

#endif
