#include "sptr_model.h"

#include <stdlib.h>
#include <string.h>

__extension__ typedef unsigned __int128 u128;

/* REASON CODES */
enum {
    RSN_PASS = 0,
    RSN_FRAMING = 1,
    RSN_CRC = 2,
    RSN_SEQUENCE = 3,
    RSN_KILL_GLOBAL = 4,
    RSN_PARITY = 5,
    RSN_UNKNOWN = 6,
    RSN_KILL_ACCOUNT = 7,
    RSN_DATE_QTY = 8,
    RSN_UNSUPPORTED = 9,
    RSN_SETTLE_WINDOW = 10,
    RSN_SETTLE_WEEKEND = 11,
    RSN_SETTLE_MATURITY = 12,
    RSN_MAX_FACE = 13,
    RSN_PRICE_COLLAR = 14,
    RSN_MAX_NOTIONAL = 15,
    RSN_RATE = 16,
    RSN_ACCOUNT_LIMIT = 17,
    RSN_ISSUER_LIMIT = 18
};

enum { TABLE_INSTR = 0, TABLE_ACCT = 1, TABLE_ISSUER = 2, TABLE_COUNT = 3 };

#define MAX_WORDS 11
#define ORDER_BEATS 8
#define TICK_MASK ((UINT64_C(1) << 48) - 1)
#define ELAPSED_MAX 65535u
#define SETTLE_WINDOW_DAYS 30
#define AW_MAX 16

static const int table_words[TABLE_COUNT] = {7, 11, 3};

/* Bits kept on commit, per table and staging word */
static const uint32_t table_masks[TABLE_COUNT][MAX_WORDS] = {
    {0x03FF007Fu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x0000FFFFu},
    {0x00000003u, 0xFFFFFFFFu, 0x000000FFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
     0xFFFFFFFFu, 0xFFFFFFFFu, 0x0000FFFFu, 0x0000FFFFu},
    {0x00000001u, 0xFFFFFFFFu, 0xFFFFFFFFu}};

typedef struct {
    uint32_t word[MAX_WORDS];
    int bad;
} entry_t;

typedef struct {
    uint64_t buy;
    uint64_t sell;
    int bad;
} acct_expo_t;

typedef struct {
    uint64_t open;
    int bad;
} issuer_expo_t;

typedef struct {
    uint32_t level;
    uint64_t tick;
    int bad;
} bucket_t;

typedef struct {
    int enabled;
    int conv;
    int freq_code;
    int eom;
    uint32_t issuer;
    uint32_t coupon;
    uint32_t maturity;
    uint32_t dated;
    uint32_t first;
    uint32_t ref_price;
    uint32_t collar;
} instr_t;

typedef struct {
    int enabled;
    int kill;
    uint64_t max_face;
    uint64_t max_notional;
    uint64_t buy_limit;
    uint64_t sell_limit;
    uint32_t rate;
    uint32_t burst;
} acct_t;

static struct {
    int size[TABLE_COUNT];
    entry_t *entries[TABLE_COUNT];
    uint32_t staging[TABLE_COUNT][MAX_WORDS];
    uint32_t readback[TABLE_COUNT][MAX_WORDS];
    int readback_perr[TABLE_COUNT];

    acct_expo_t *acct_expo;
    issuer_expo_t *issuer_expo;
    bucket_t *buckets;
    int inject_bucket;

    uint64_t xacc_ra;
    uint64_t xacc_rb;
    int xacc_perr;

    int kill;
    uint32_t busdate;
    uint32_t seq_last;
    uint32_t ingress;

    uint64_t beat[ORDER_BEATS];
    int keep[ORDER_BEATS];
    int last[ORDER_BEATS];
    int beats;
} model;

/* CALENDAR */

static int date_year(uint32_t date) { return (int)(date >> 16); }
static int date_month(uint32_t date) { return (int)((date >> 8) & 0xFF); }
static int date_day(uint32_t date) { return (int)(date & 0xFF); }

static uint32_t make_date(int year, int month, int day)
{
    return ((uint32_t)year << 16) | ((uint32_t)month << 8) | (uint32_t)day;
}

static int floor_div(int a, int b)
{
    int q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0)))
        q--;
    return q;
}

static int is_leap(int year)
{
    return (year % 4 == 0 && year % 100 != 0) || year % 400 == 0;
}

static int month_length(int year, int month)
{
    static const int lengths[12] = {31, 28, 31, 30, 31, 30, 31, 31, 30, 31, 30, 31};
    if (month < 1 || month > 12)
        return 31;
    if (month == 2 && is_leap(year))
        return 29;
    return lengths[month - 1];
}

/* Days since 1970-01-01 of a proleptic Gregorian date */
static long days_from_civil(long year, long month, long day)
{
    long era, year_of_era, day_of_year, day_of_era;
    year -= month <= 2;
    era = (year >= 0 ? year : year - 399) / 400;
    year_of_era = year - era * 400;
    day_of_year = (153 * (month > 2 ? month - 3 : month + 9) + 2) / 5 + day - 1;
    day_of_era = year_of_era * 365 + year_of_era / 4 - year_of_era / 100 + day_of_year;
    return era * 146097 + day_of_era - 719468;
}

int sptr_m_date_ok(uint32_t date)
{
    int year = date_year(date);
    int month = date_month(date);
    int day = date_day(date);
    if (year < 1900 || year > 2299)
        return 0;
    if (month < 1 || month > 12)
        return 0;
    return day >= 1 && day <= month_length(year, month);
}

int sptr_m_day_number(uint32_t date)
{
    return (int)(days_from_civil(date_year(date), date_month(date), date_day(date)) -
                 days_from_civil(1900, 1, 1));
}

int sptr_m_weekday(uint32_t date)
{
    int days = sptr_m_day_number(date);
    return days - 7 * floor_div(days, 7);
}

/* COUPON DATES */

static const int freq_per_year[4] = {1, 2, 4, 12};

static uint32_t coupon_date(int month_index, int maturity_day, int eom)
{
    int year = floor_div(month_index, 12);
    int month = month_index - 12 * year + 1;
    int length = month_length(year, month);
    int day = eom ? length : (maturity_day < length ? maturity_day : length);
    return make_date(year, month, day);
}

void sptr_m_coupon_dates(uint32_t settle, uint32_t maturity, int freq_code, int eom,
                         uint32_t *prev, uint32_t *next)
{
    int period = 12 / freq_per_year[freq_code & 3];
    int settle_month = date_year(settle) * 12 + date_month(settle) - 1;
    int maturity_month = date_year(maturity) * 12 + date_month(maturity) - 1;
    int maturity_day = date_day(maturity);
    int k = floor_div(maturity_month - settle_month + period - 1, period);
    uint32_t candidate = coupon_date(maturity_month - k * period, maturity_day, eom);

    if (candidate > settle) {
        k++;
        candidate = coupon_date(maturity_month - k * period, maturity_day, eom);
    }
    *prev = candidate;
    *next = coupon_date(maturity_month - (k - 1) * period, maturity_day, eom);
}

/* DAY COUNTS */

void sptr_m_day_count(int conv, int freq_code, uint32_t start, uint32_t settle,
                      uint32_t prev, uint32_t next, int *n, int *d)
{
    int y1 = date_year(start), m1 = date_month(start), d1 = date_day(start);
    int y2 = date_year(settle), m2 = date_month(settle), d2 = date_day(settle);
    int actual = sptr_m_day_number(settle) - sptr_m_day_number(start);

    switch (conv) {
    case 0:
        if (d1 == 31)
            d1 = 30;
        if (d2 == 31 && d1 == 30)
            d2 = 30;
        *n = 360 * (y2 - y1) + 30 * (m2 - m1) + (d2 - d1);
        *d = 360;
        break;
    case 1:
        if (d1 == 31)
            d1 = 30;
        if (d2 == 31)
            d2 = 30;
        *n = 360 * (y2 - y1) + 30 * (m2 - m1) + (d2 - d1);
        *d = 360;
        break;
    case 2:
        *n = actual;
        *d = 360;
        break;
    case 3:
        *n = actual;
        *d = 365;
        break;
    case 4:
        *n = actual;
        *d = freq_per_year[freq_code & 3] * (sptr_m_day_number(next) - sptr_m_day_number(prev));
        break;
    default:
        *n = 0;
        *d = 0;
        break;
    }
}

/* AMOUNTS */

void sptr_m_amounts(uint64_t qty, uint32_t price, uint32_t coupon, int n, int d,
                    uint64_t *principal, uint64_t *accrued)
{
    *principal = (uint64_t)(((u128)qty * price) / 1000000u);
    if (n <= 0 || d <= 0)
        *accrued = 0;
    else
        *accrued = (uint64_t)(((u128)qty * coupon * (u128)n) / ((u128)d * 1000000u));
}

/* CRC-32 */

static uint32_t crc_update(uint32_t crc, const uint8_t *buf, int len)
{
    static uint32_t table[256];
    static int table_ready;
    int i;

    if (!table_ready) {
        for (i = 0; i < 256; i++) {
            uint32_t value = (uint32_t)i;
            int bit;
            for (bit = 0; bit < 8; bit++)
                value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
            table[i] = value;
        }
        table_ready = 1;
    }
    crc = ~crc;
    for (i = 0; i < len; i++)
        crc = table[(crc ^ buf[i]) & 0xFF] ^ (crc >> 8);
    return ~crc;
}

uint32_t sptr_m_crc32_bytes(const uint8_t *buf, int len)
{
    return crc_update(0, buf, len);
}

static void beats_to_bytes(const uint64_t *beats, uint8_t *bytes)
{
    int i;
    for (i = 0; i < 8 * ORDER_BEATS; i++)
        bytes[i] = (uint8_t)(beats[i / 8] >> (8 * (i % 8)));
}

uint32_t sptr_m_crc32_order(uint64_t b0, uint64_t b1, uint64_t b2, uint64_t b3,
                            uint64_t b4, uint64_t b5, uint64_t b6, uint64_t b7)
{
    uint64_t beats[ORDER_BEATS] = {b0, b1, b2, b3, b4, b5, b6, b7};
    uint8_t bytes[8 * ORDER_BEATS];
    beats_to_bytes(beats, bytes);
    return crc_update(0, bytes, 60);
}

/* STATE */

static void free_state(void)
{
    int t;
    for (t = 0; t < TABLE_COUNT; t++) {
        free(model.entries[t]);
        model.entries[t] = NULL;
    }
    free(model.acct_expo);
    free(model.issuer_expo);
    free(model.buckets);
    model.acct_expo = NULL;
    model.issuer_expo = NULL;
    model.buckets = NULL;
}

static int clamp_aw(int aw)
{
    if (aw < 0)
        return 0;
    return aw > AW_MAX ? AW_MAX : aw;
}

void sptr_m_reset(int instr_aw, int acct_aw, int issuer_aw)
{
    int t;

    free_state();
    memset(&model, 0, sizeof model);
    model.size[TABLE_INSTR] = 1 << clamp_aw(instr_aw);
    model.size[TABLE_ACCT] = 1 << clamp_aw(acct_aw);
    model.size[TABLE_ISSUER] = 1 << clamp_aw(issuer_aw);
    for (t = 0; t < TABLE_COUNT; t++)
        model.entries[t] = calloc((size_t)model.size[t], sizeof(entry_t));
    model.acct_expo = calloc((size_t)model.size[TABLE_ACCT], sizeof(acct_expo_t));
    model.issuer_expo = calloc((size_t)model.size[TABLE_ISSUER], sizeof(issuer_expo_t));
    model.buckets = calloc((size_t)model.size[TABLE_ACCT], sizeof(bucket_t));
    model.kill = 1;
}

/* The default sizes are used when a testbench calls in before its first reset */
static void ensure_state(void)
{
    if (!model.entries[0])
        sptr_m_reset(14, 12, 10);
}

void sptr_m_set_kill(int on)
{
    ensure_state();
    model.kill = on != 0;
}

void sptr_m_set_busdate(uint32_t date)
{
    ensure_state();
    model.busdate = date;
}

void sptr_m_set_seq_last(uint32_t seq)
{
    ensure_state();
    model.seq_last = seq;
}

uint32_t sptr_m_get_seq_last(void) { return model.seq_last; }

static int table_ok(int table)
{
    ensure_state();
    return table >= 0 && table < TABLE_COUNT;
}

/* TABLES */

void sptr_m_stage_word(int table, int word, uint32_t value)
{
    ensure_state();
    if (table < 0 || table >= TABLE_COUNT || word < 0 || word >= table_words[table])
        return;
    model.staging[table][word] = value;
}

void sptr_m_commit(int table, int index, int bad_parity)
{
    entry_t *entry;
    int w;

    if (!table_ok(table) || index < 0 || index >= model.size[table])
        return;
    entry = &model.entries[table][index];
    for (w = 0; w < MAX_WORDS; w++)
        entry->word[w] = w < table_words[table] ? model.staging[table][w] & table_masks[table][w] : 0;
    entry->bad = bad_parity != 0;
}

void sptr_m_readback(int table, int index, int word, uint32_t *value, int *perr)
{
    *value = 0;
    *perr = 0;
    if (!table_ok(table))
        return;
    if (index >= 0 && index < model.size[table]) {
        const entry_t *entry = &model.entries[table][index];
        memcpy(model.readback[table], entry->word, sizeof entry->word);
        model.readback_perr[table] = entry->bad;
    }
    if (word >= 0 && word < table_words[table])
        *value = model.readback[table][word];
    *perr = model.readback_perr[table];
}

static instr_t decode_instr(const entry_t *entry)
{
    instr_t instr;
    uint32_t w0 = entry->word[0];
    instr.enabled = (int)(w0 & 1);
    instr.conv = (int)((w0 >> 1) & 7);
    instr.freq_code = (int)((w0 >> 4) & 3);
    instr.eom = (int)((w0 >> 6) & 1);
    instr.issuer = (w0 >> 16) & 0x3FF;
    instr.coupon = entry->word[1];
    instr.maturity = entry->word[2];
    instr.dated = entry->word[3];
    instr.first = entry->word[4];
    instr.ref_price = entry->word[5];
    instr.collar = entry->word[6] & 0xFFFF;
    return instr;
}

static uint64_t word_pair(const entry_t *entry, int low)
{
    return (uint64_t)entry->word[low] | ((uint64_t)entry->word[low + 1] << 32);
}

static acct_t decode_acct(const entry_t *entry)
{
    acct_t acct;
    acct.enabled = (int)(entry->word[0] & 1);
    acct.kill = (int)((entry->word[0] >> 1) & 1);
    acct.max_face = word_pair(entry, 1) & ((UINT64_C(1) << 40) - 1);
    acct.max_notional = word_pair(entry, 3);
    acct.buy_limit = word_pair(entry, 5);
    acct.sell_limit = word_pair(entry, 7);
    acct.rate = entry->word[9] & 0xFFFF;
    acct.burst = entry->word[10] & 0xFFFF;
    return acct;
}

/* EXPOSURE ACCESS AND BUCKETS */

static uint64_t add_saturating(uint64_t value, uint64_t delta)
{
    int64_t signed_delta = (int64_t)delta;
    if (signed_delta >= 0) {
        uint64_t sum = value + (uint64_t)signed_delta;
        return sum < value ? UINT64_MAX : sum;
    }
    {
        uint64_t magnitude = (uint64_t)(-(signed_delta + 1)) + 1;
        return magnitude > value ? 0 : value - magnitude;
    }
}

void sptr_m_xacc(int op, int target, int index, uint64_t a, uint64_t b, int bad_parity,
                 uint64_t *ra, uint64_t *rb, int *perr)
{
    int in_range;

    ensure_state();
    if (target == 0)
        in_range = index >= 0 && index < model.size[TABLE_ACCT];
    else
        in_range = index >= 0 && index < model.size[TABLE_ISSUER];

    if (in_range && target == 0) {
        acct_expo_t *word = &model.acct_expo[index];
        model.xacc_perr = word->bad;
        model.xacc_ra = word->buy;
        model.xacc_rb = word->sell;
        if (op == 1) {
            word->buy = a;
            word->sell = b;
            word->bad = bad_parity != 0;
            if (!model.xacc_perr) {
                model.xacc_ra = a;
                model.xacc_rb = b;
            }
        } else if (op == 2 && !word->bad) {
            word->buy = add_saturating(word->buy, a);
            word->sell = add_saturating(word->sell, b);
            word->bad = bad_parity != 0;
            model.xacc_ra = word->buy;
            model.xacc_rb = word->sell;
        }
    } else if (in_range) {
        issuer_expo_t *word = &model.issuer_expo[index];
        model.xacc_perr = word->bad;
        model.xacc_ra = word->open;
        model.xacc_rb = 0;
        if (op == 1) {
            word->open = a;
            word->bad = bad_parity != 0;
            if (!model.xacc_perr)
                model.xacc_ra = a;
        } else if (op == 2 && !word->bad) {
            word->open = add_saturating(word->open, a);
            word->bad = bad_parity != 0;
            model.xacc_ra = word->open;
        }
    }
    *ra = model.xacc_ra;
    *rb = model.xacc_rb;
    *perr = model.xacc_perr;
}

void sptr_m_inject_bucket(void)
{
    ensure_state();
    model.inject_bucket = 1;
}

void sptr_m_bucket(int acct, int *level, uint64_t *last_tick, int *perr)
{
    *level = 0;
    *last_tick = 0;
    *perr = 0;
    ensure_state();
    if (acct < 0 || acct >= model.size[TABLE_ACCT])
        return;
    *level = (int)model.buckets[acct].level;
    *last_tick = model.buckets[acct].tick;
    *perr = model.buckets[acct].bad;
}

static void write_bucket(int acct, uint32_t level, uint64_t tick)
{
    bucket_t *bucket = &model.buckets[acct];
    bucket->level = level & 0xFFFF;
    bucket->tick = tick & TICK_MASK;
    bucket->bad = model.inject_bucket;
    model.inject_bucket = 0;
}

static uint32_t refill_level(const bucket_t *bucket, const acct_t *acct, uint64_t tick)
{
    uint64_t elapsed = 0;
    uint64_t level;

    if (tick >= bucket->tick) {
        elapsed = tick - bucket->tick;
        if (elapsed > ELAPSED_MAX)
            elapsed = ELAPSED_MAX;
    }
    level = bucket->level + elapsed * acct->rate;
    if (level > acct->burst)
        level = acct->burst;
    return (uint32_t)level;
}

uint64_t sptr_m_acct_open(int acct, int sell)
{
    ensure_state();
    if (acct < 0 || acct >= model.size[TABLE_ACCT])
        return 0;
    return sell ? model.acct_expo[acct].sell : model.acct_expo[acct].buy;
}

uint64_t sptr_m_issuer_open(int issuer)
{
    ensure_state();
    if (issuer < 0 || issuer >= model.size[TABLE_ISSUER])
        return 0;
    return model.issuer_expo[issuer].open;
}

/* MESSAGES */

typedef struct {
    uint32_t acct;
    uint32_t instr;
    int side;
    uint32_t price;
    uint64_t qty;
    uint32_t settle;
} order_t;

static order_t order_fields(void)
{
    order_t order;
    order.acct = (uint32_t)(model.beat[0] >> 16) & 0xFFFF;
    order.instr = (uint32_t)model.beat[1] & 0xFFFF;
    order.side = (int)((model.beat[1] >> 16) & 0xFF);
    order.price = (uint32_t)(model.beat[1] >> 32);
    order.qty = model.beat[2] & ((UINT64_C(1) << 40) - 1);
    order.settle = (uint32_t)model.beat[3];
    return order;
}

void sptr_m_msg_beat(uint64_t data, int keep, int last)
{
    ensure_state();
    if (model.beats < ORDER_BEATS) {
        model.beat[model.beats] = data;
        model.keep[model.beats] = keep & 0xFF;
        model.last[model.beats] = last != 0;
    }
    model.beats++;
}

static int rx_verdict(void)
{
    int i;
    uint8_t bytes[8 * ORDER_BEATS];
    uint32_t crc_field;
    uint32_t seq;

    if (model.beats != ORDER_BEATS || !model.last[ORDER_BEATS - 1])
        return RSN_FRAMING;
    for (i = 0; i < ORDER_BEATS; i++)
        if (model.keep[i] != 0xFF)
            return RSN_FRAMING;
    if ((model.beat[0] & 0xFF) != 0x01 || ((model.beat[0] >> 8) & 0xFF) != 64)
        return RSN_FRAMING;
    if (((model.beat[1] >> 16) & 0xFF) > 1)
        return RSN_FRAMING;

    beats_to_bytes(model.beat, bytes);
    crc_field = (uint32_t)(model.beat[7] >> 32);
    if (crc_update(0, bytes, 60) != crc_field)
        return RSN_CRC;

    seq = (uint32_t)(model.beat[0] >> 32);
    if (seq <= model.seq_last)
        return RSN_SEQUENCE;
    model.seq_last = seq;
    return RSN_PASS;
}

typedef struct {
    order_t order;
    int acct_in;
    int instr_in;
    int issuer_in;
    instr_t instr;
    acct_t acct;
    int issuer_enabled;
    uint64_t issuer_limit;
    int parity;
    bucket_t *bucket;
    acct_expo_t *acct_expo;
    issuer_expo_t *issuer_expo;
} lookup_t;

/* Entries and state words of an order. The issuer words count only behind an in-range
   instrument, because otherwise the issuer index does not belong to the order. */
static lookup_t order_lookup(void)
{
    static const entry_t zero_entry;
    lookup_t lookup;
    const entry_t *instr_entry = &zero_entry;
    const entry_t *acct_entry = &zero_entry;
    const entry_t *issuer_entry = &zero_entry;

    memset(&lookup, 0, sizeof lookup);
    lookup.order = order_fields();
    lookup.acct_in = lookup.order.acct < (uint32_t)model.size[TABLE_ACCT];
    lookup.instr_in = lookup.order.instr < (uint32_t)model.size[TABLE_INSTR];
    if (lookup.instr_in)
        instr_entry = &model.entries[TABLE_INSTR][lookup.order.instr];
    if (lookup.acct_in) {
        acct_entry = &model.entries[TABLE_ACCT][lookup.order.acct];
        lookup.bucket = &model.buckets[lookup.order.acct];
        lookup.acct_expo = &model.acct_expo[lookup.order.acct];
    }
    lookup.instr = decode_instr(instr_entry);
    lookup.acct = decode_acct(acct_entry);
    lookup.issuer_in = lookup.instr_in && lookup.instr.issuer < (uint32_t)model.size[TABLE_ISSUER];
    if (lookup.issuer_in) {
        issuer_entry = &model.entries[TABLE_ISSUER][lookup.instr.issuer];
        lookup.issuer_expo = &model.issuer_expo[lookup.instr.issuer];
    }
    lookup.issuer_enabled = (int)(issuer_entry->word[0] & 1);
    lookup.issuer_limit = word_pair(issuer_entry, 1);

    lookup.parity = instr_entry->bad || acct_entry->bad || issuer_entry->bad;
    if (lookup.acct_in)
        lookup.parity |= lookup.acct_expo->bad || lookup.bucket->bad;
    if (lookup.issuer_in)
        lookup.parity |= lookup.issuer_expo->bad;
    return lookup;
}

/* Reasons from KILL_GLOBAL to UNSUPPORTED, or -1 when the order is priced */
static int unpriced_reason(const lookup_t *lookup)
{
    const order_t *order = &lookup->order;
    const instr_t *instr = &lookup->instr;

    if (model.kill)
        return RSN_KILL_GLOBAL;
    if (lookup->parity)
        return RSN_PARITY;
    if (!lookup->acct_in || !lookup->instr_in || !lookup->issuer_in || !lookup->acct.enabled ||
        !instr->enabled || !lookup->issuer_enabled)
        return RSN_UNKNOWN;
    if (lookup->acct.kill)
        return RSN_KILL_ACCOUNT;
    if (!sptr_m_date_ok(order->settle) || !sptr_m_date_ok(model.busdate) ||
        !sptr_m_date_ok(instr->maturity) || !sptr_m_date_ok(instr->dated) ||
        !sptr_m_date_ok(instr->first) || order->settle < instr->dated || order->qty == 0)
        return RSN_DATE_QTY;
    if (instr->conv > 4 || (instr->conv == 4 && order->settle < instr->first))
        return RSN_UNSUPPORTED;
    return -1;
}

static void price_order(const lookup_t *lookup, uint64_t *principal, uint64_t *accrued)
{
    const order_t *order = &lookup->order;
    const instr_t *instr = &lookup->instr;
    uint32_t prev, next, start;
    int n, d;

    sptr_m_coupon_dates(order->settle, instr->maturity, instr->freq_code, instr->eom, &prev, &next);
    start = order->settle < instr->first ? instr->dated : prev;
    sptr_m_day_count(instr->conv, instr->freq_code, start, order->settle, prev, next, &n, &d);
    sptr_m_amounts(order->qty, order->price, instr->coupon, n, d, principal, accrued);
}

static int day_diff(uint32_t later, uint32_t earlier)
{
    return sptr_m_day_number(later) - sptr_m_day_number(earlier);
}

static int price_outside_collar(uint32_t price, const instr_t *instr)
{
    uint64_t distance = price > instr->ref_price ? price - instr->ref_price : instr->ref_price - price;
    return (u128)distance * 10000u > (u128)instr->collar * instr->ref_price;
}

/* Reasons from SETTLE_WINDOW to ISSUER_LIMIT, or PASS */
static int limit_reason(const lookup_t *lookup, uint64_t notional, uint32_t level)
{
    const order_t *order = &lookup->order;
    const acct_t *acct = &lookup->acct;
    uint64_t side_open = order->side ? lookup->acct_expo->sell : lookup->acct_expo->buy;
    uint64_t side_limit = order->side ? acct->sell_limit : acct->buy_limit;
    int days_out = day_diff(order->settle, model.busdate);

    if (days_out < 0 || days_out > SETTLE_WINDOW_DAYS)
        return RSN_SETTLE_WINDOW;
    if (sptr_m_weekday(order->settle) >= 5)
        return RSN_SETTLE_WEEKEND;
    if (order->settle >= lookup->instr.maturity)
        return RSN_SETTLE_MATURITY;
    if (order->qty > acct->max_face)
        return RSN_MAX_FACE;
    if (price_outside_collar(order->price, &lookup->instr))
        return RSN_PRICE_COLLAR;
    if (notional > acct->max_notional)
        return RSN_MAX_NOTIONAL;
    if (level == 0)
        return RSN_RATE;
    if ((u128)side_open + notional > side_limit)
        return RSN_ACCOUNT_LIMIT;
    if ((u128)lookup->issuer_expo->open + notional > lookup->issuer_limit)
        return RSN_ISSUER_LIMIT;
    return RSN_PASS;
}

static int order_verdict(uint64_t tick, uint64_t *principal, uint64_t *accrued)
{
    lookup_t lookup = order_lookup();
    bucket_t *bucket = lookup.bucket;
    uint32_t level = 0;
    uint64_t notional;
    int reason;

    *principal = 0;
    *accrued = 0;
    tick &= TICK_MASK;
    if (bucket && !bucket->bad)
        level = refill_level(bucket, &lookup.acct, tick);

    reason = unpriced_reason(&lookup);
    if (reason < 0) {
        price_order(&lookup, principal, accrued);
        notional = *principal + *accrued;
        reason = limit_reason(&lookup, notional, level);
        if (reason == RSN_PASS) {
            if (lookup.order.side)
                lookup.acct_expo->sell += notional;
            else
                lookup.acct_expo->buy += notional;
            lookup.issuer_expo->open += notional;
            level--;
        }
    }

    /* Every job with an in-range account writes its bucket back, a corrupt one as empty */
    if (bucket)
        write_bucket((int)lookup.order.acct, bucket->bad ? 0 : level, tick);
    return reason;
}

void sptr_m_msg_end(uint64_t tick, int *is_pass, uint64_t *r0, uint64_t *r1, uint64_t *r2,
                    uint64_t *r3)
{
    int stored = model.beats < ORDER_BEATS ? model.beats : ORDER_BEATS;
    uint64_t principal = 0, accrued = 0;
    uint32_t seq = stored > 0 ? (uint32_t)(model.beat[0] >> 32) : 0;
    uint64_t clid = stored >= 5 ? model.beat[4] : 0;
    int reason;

    ensure_state();
    if (stored == 0)
        reason = RSN_FRAMING;
    else
        reason = rx_verdict();
    if (reason == RSN_PASS)
        reason = order_verdict(tick, &principal, &accrued);

    *is_pass = reason == RSN_PASS;
    *r0 = clid;
    *r1 = principal;
    *r2 = accrued;
    *r3 = (uint64_t)seq | ((uint64_t)(model.ingress & 0xFFFF) << 32) | ((uint64_t)stored << 48) |
          ((uint64_t)reason << 56);

    model.ingress++;
    model.beats = 0;
}

int sptr_m_msg_count(void) { return (int)model.ingress; }
