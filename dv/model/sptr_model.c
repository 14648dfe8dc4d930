#include "sptr_model.h"

#include <stdlib.h>
#include <string.h>

__extension__ typedef unsigned __int128 u128;
__extension__ typedef __int128 s128;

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
    RSN_ISSUER_LIMIT = 18,
    RSN_NO_HANDLE = 19
};

/* REPORT OUTCOMES, also the report counter index */
enum {
    XOUT_FILL = 0,
    XOUT_PARTIAL = 1,
    XOUT_CANCEL = 2,
    XOUT_VENUE_REJECT = 3,
    XOUT_OVERFILL = 4,
    XOUT_NOT_OPEN = 5,
    XOUT_FRAMING = 6,
    XOUT_CRC = 7,
    XOUT_ENTRY_PARITY = 8,
    XOUT_UNPRICED = 9,
    XOUT_EXPO_PARITY = 10,
    XOUT_COUNT = 11
};

enum { RPT_FILL = 0, RPT_PARTIAL = 1, RPT_CANCEL = 2, RPT_VENUE_REJECT = 3 };

enum { TABLE_INSTR = 0, TABLE_ACCT = 1, TABLE_ISSUER = 2, TABLE_COUNT = 3 };

#define MAX_WORDS 11
#define ORDER_BEATS 8
#define TICK_MASK ((UINT64_C(1) << 48) - 1)
#define ELAPSED_MAX 65535u
#define SETTLE_WINDOW_DAYS 30
#define AW_MAX 16
#define HANDLE_AW_MAX 14
#define REPORT_BEATS 4
#define OOT_WORDS 6
#define TABLE_OOT 6
#define PENDING_MAX 1024
#define WINDOW_REPORTS 16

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
    int open;
    int side;
    uint32_t acct;
    uint32_t instr;
    uint32_t issuer;
    uint64_t remaining;
    uint32_t price;
    uint32_t settle;
    int bad;
} oot_t;

typedef struct {
    uint64_t value;
    int bad;
} state_word_t;

typedef struct {
    int handle;
    int bad;
} free_word_t;

/* A report between its classification and its exposure stage */
typedef struct {
    int handle;
    int outcome;
    int closing;
    int fill;
    int side;
    uint32_t acct;
    uint32_t issuer;
    int price_ok;
    uint64_t amount_a;
    uint64_t amount_b;
} pending_report_t;

/* The last Gate-X order that passed every check but the handle, kept so that its verdict can
   be turned to the other side of the closing-report window */
typedef struct {
    int valid;
    uint32_t ingress;
    int passed;
    int handle;
    int side;
    uint32_t acct;
    uint32_t instr;
    uint32_t issuer;
    uint64_t qty;
    uint32_t price;
    uint32_t settle;
    uint64_t notional;
    oot_t old_entry;
    state_word_t old_reservation;
    uint64_t beat[8];
} handle_check_t;

/* The last order that reached its limit compares, kept so that an order inside the window of a
   report's release can be decided again with that release seen */
typedef struct {
    int valid;
    uint32_t ingress;
    uint32_t compares;
    int reason;
    int release_only;
    uint32_t alternatives;
    uint64_t side_limit;
    uint64_t issuer_limit;
    handle_check_t order;
} limit_note_t;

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

    /* Gate-X */
    int gate_x;
    int handles;
    oot_t *oot;
    state_word_t *reservation;
    state_word_t *filled_net;
    free_word_t *free_list;
    int free_head;
    int free_count;
    int free_overflow;
    int lost;
    int lost_position;
    int inject_free;
    uint32_t oot_staging[OOT_WORDS];
    uint32_t oot_readback[OOT_WORDS];
    int oot_readback_perr;
    uint32_t xcount[XOUT_COUNT];
    int last_handle;
    handle_check_t check;
    uint64_t pass_beat[ORDER_BEATS];
    uint64_t rbeat[REPORT_BEATS];
    int rkeep[REPORT_BEATS];
    int rlast[REPORT_BEATS];
    int rbeats;
    pending_report_t pending[PENDING_MAX];
    int pending_head;
    int pending_count;

    /* releases since the last limit compare of each account side (buy first) and issuer */
    uint64_t *released_acct;
    uint64_t *released_issuer;
    uint32_t limit_compares;
    uint32_t release_passes;
    limit_note_t note;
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
    free(model.released_acct);
    free(model.released_issuer);
    model.released_acct = NULL;
    model.released_issuer = NULL;
    model.acct_expo = NULL;
    model.issuer_expo = NULL;
    model.buckets = NULL;
    free(model.oot);
    free(model.reservation);
    free(model.filled_net);
    free(model.free_list);
    model.oot = NULL;
    model.reservation = NULL;
    model.filled_net = NULL;
    model.free_list = NULL;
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
    model.released_acct = calloc(2 * (size_t)model.size[TABLE_ACCT], sizeof(uint64_t));
    model.released_issuer = calloc((size_t)model.size[TABLE_ISSUER], sizeof(uint64_t));
    model.kill = 1;
    model.last_handle = -1;
}

/* Gate-X: the sweep closes every entry and fills the free list in ascending order */
void sptr_m_reset_x(int instr_aw, int acct_aw, int issuer_aw, int handle_aw)
{
    int h;

    sptr_m_reset(instr_aw, acct_aw, issuer_aw);
    if (handle_aw > HANDLE_AW_MAX)
        handle_aw = HANDLE_AW_MAX;
    model.gate_x = 1;
    model.handles = 1 << clamp_aw(handle_aw);
    model.oot = calloc((size_t)model.handles, sizeof(oot_t));
    model.reservation = calloc((size_t)model.handles, sizeof(state_word_t));
    model.filled_net = calloc((size_t)model.size[TABLE_ACCT], sizeof(state_word_t));
    model.free_list = calloc((size_t)model.handles, sizeof(free_word_t));
    for (h = 0; h < model.handles; h++)
        model.free_list[h].handle = h;
    model.free_count = model.handles;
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

/* OPEN-ORDER ENTRIES IN THE STAGING WORD LAYOUT */

static const uint32_t oot_masks[OOT_WORDS] = {0x03FF0003u, 0x3FFF0FFFu, 0xFFFFFFFFu,
                                              0x000000FFu, 0xFFFFFFFFu, 0xFFFFFFFFu};

static void oot_to_words(const oot_t *entry, uint32_t *words)
{
    words[0] = (uint32_t)(entry->open & 1) | (uint32_t)(entry->side & 1) << 1 | entry->issuer << 16;
    words[1] = entry->acct | entry->instr << 16;
    words[2] = (uint32_t)entry->remaining;
    words[3] = (uint32_t)(entry->remaining >> 32);
    words[4] = entry->price;
    words[5] = entry->settle;
}

static void words_to_oot(const uint32_t *staged, oot_t *entry)
{
    uint32_t words[OOT_WORDS];
    int w;
    for (w = 0; w < OOT_WORDS; w++)
        words[w] = staged[w] & oot_masks[w];
    entry->open = (int)(words[0] & 1);
    entry->side = (int)((words[0] >> 1) & 1);
    entry->issuer = words[0] >> 16;
    entry->acct = words[1] & 0xFFF;
    entry->instr = words[1] >> 16;
    entry->remaining = (uint64_t)words[2] | (uint64_t)words[3] << 32;
    entry->price = words[4];
    entry->settle = words[5];
}

static int handle_ok(int handle)
{
    return model.gate_x && handle >= 0 && handle < model.handles;
}

/* TABLES */

void sptr_m_stage_word(int table, int word, uint32_t value)
{
    ensure_state();
    if (table == TABLE_OOT) {
        if (word >= 0 && word < OOT_WORDS)
            model.oot_staging[word] = value;
        return;
    }
    if (table < 0 || table >= TABLE_COUNT || word < 0 || word >= table_words[table])
        return;
    model.staging[table][word] = value;
}

void sptr_m_commit(int table, int index, int bad_parity)
{
    entry_t *entry;
    int w;

    ensure_state();
    if (table == TABLE_OOT) {
        if (handle_ok(index)) {
            words_to_oot(model.oot_staging, &model.oot[index]);
            model.oot[index].bad = bad_parity != 0;
        }
        return;
    }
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
    ensure_state();
    if (table == TABLE_OOT) {
        if (handle_ok(index)) {
            oot_to_words(&model.oot[index], model.oot_readback);
            model.oot_readback_perr = model.oot[index].bad;
        }
        if (word >= 0 && word < OOT_WORDS)
            *value = model.oot_readback[word];
        *perr = model.oot_readback_perr;
        return;
    }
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

static uint64_t add_signed_saturating(uint64_t value, uint64_t delta)
{
    int64_t current = (int64_t)value;
    int64_t signed_delta = (int64_t)delta;
    if (signed_delta > 0 && current > INT64_MAX - signed_delta)
        return (uint64_t)INT64_MAX;
    if (signed_delta < 0 && current < INT64_MIN - signed_delta)
        return (uint64_t)INT64_MIN;
    return (uint64_t)(current + signed_delta);
}

/* Gate-X targets 2 (reservation by handle) and 3 (filled net by account) */
static void xacc_state_word(int op, int target, int index, uint64_t a, int bad_parity)
{
    state_word_t *word;

    if (target == 2 && !handle_ok(index))
        return;
    if (target == 3 && (!model.gate_x || index < 0 || index >= model.size[TABLE_ACCT]))
        return;
    word = target == 2 ? &model.reservation[index] : &model.filled_net[index];
    model.xacc_perr = word->bad;
    model.xacc_ra = word->value;
    model.xacc_rb = 0;
    if (op == 1) {
        word->value = a;
        word->bad = bad_parity != 0;
        if (!model.xacc_perr)
            model.xacc_ra = a;
    } else if (op == 2 && !word->bad) {
        if (target == 2)
            word->value = add_saturating(word->value, a);
        else
            word->value = add_signed_saturating(word->value, a);
        word->bad = bad_parity != 0;
        model.xacc_ra = word->value;
    }
}

void sptr_m_xacc(int op, int target, int index, uint64_t a, uint64_t b, int bad_parity,
                 uint64_t *ra, uint64_t *rb, int *perr)
{
    int in_range;

    ensure_state();
    if (op == 3 || target < 0 || target > 3) {
        in_range = 0;
    } else if (target >= 2) {
        xacc_state_word(op, target, index, a, bad_parity);
        in_range = 0;
    } else if (target == 0)
        in_range = index >= 0 && index < model.size[TABLE_ACCT];
    else
        in_range = index >= 0 && index < model.size[TABLE_ISSUER];

    if (in_range && (op == 1 || op == 2)) {
        if (target == 0) {
            model.released_acct[2 * index] = 0;
            model.released_acct[2 * index + 1] = 0;
        } else
            model.released_issuer[index] = 0;
    }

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

void sptr_m_inject_bucket_withdraw(void)
{
    ensure_state();
    model.inject_bucket = 0;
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

/* FREE-HANDLE LIST */

static void push_handle(int handle)
{
    free_word_t *word;
    if (model.free_count >= model.handles) {
        model.free_overflow = 1;
        return;
    }
    word = &model.free_list[(model.free_head + model.free_count) % model.handles];
    word->handle = handle;
    word->bad = model.inject_free;
    model.inject_free = 0;
    model.free_count++;
}

static free_word_t pop_handle(void)
{
    free_word_t word = model.free_list[model.free_head];
    model.free_head = (model.free_head + 1) % model.handles;
    model.free_count--;
    return word;
}

/* A pass in Gate-X takes the head of the list; a corrupt head rejects the order and is lost */
static int take_handle(int *handle)
{
    free_word_t head;
    if (model.free_count == 0)
        return RSN_NO_HANDLE;
    model.lost_position = model.free_head;
    head = pop_handle();
    if (head.bad) {
        model.lost++;
        return RSN_PARITY;
    }
    *handle = head.handle;
    return RSN_PASS;
}

static void open_entry(const handle_check_t *check, int handle)
{
    oot_t *entry = &model.oot[handle];
    entry->open = 1;
    entry->side = check->side;
    entry->acct = check->acct;
    entry->instr = check->instr;
    entry->issuer = check->issuer;
    entry->remaining = check->qty;
    entry->price = check->price;
    entry->settle = check->settle;
    entry->bad = 0;
    model.reservation[handle].value = check->notional;
    model.reservation[handle].bad = 0;
}

/* Note the order at its handle check, before its entry is written */
static void note_handle_check(const lookup_t *lookup, int handle, uint64_t notional, int passed)
{
    handle_check_t *check = &model.check;
    memset(check, 0, sizeof *check);
    check->valid = 1;
    check->passed = passed;
    check->handle = handle;
    check->side = lookup->order.side;
    check->acct = lookup->order.acct;
    check->instr = lookup->order.instr;
    check->issuer = lookup->instr.issuer;
    check->qty = lookup->order.qty;
    check->price = lookup->order.price;
    check->settle = lookup->order.settle;
    check->notional = notional;
    if (passed) {
        check->old_entry = model.oot[handle];
        check->old_reservation = model.reservation[handle];
    }
    memcpy(check->beat, model.beat, sizeof check->beat);
}

static void open_order(int handle)
{
    open_entry(&model.check, handle);
}

/* RELEASE ACCOUNTING */

/* Note an order at its limit compares. It passes only because of a release when it passes
   them and would fail them against its account side and issuer with the releases made since
   the last compare of each word added back. Both words then start a new count. */
static void note_limit_compare(const lookup_t *lookup, uint64_t notional, int reason)
{
    limit_note_t *note = &model.note;
    const order_t *order = &lookup->order;
    int side = order->side ? 1 : 0;
    uint64_t *released_side = &model.released_acct[2 * order->acct + (uint32_t)side];
    uint64_t *released_issuer = &model.released_issuer[lookup->instr.issuer];
    uint64_t side_open = side ? lookup->acct_expo->sell : lookup->acct_expo->buy;

    memset(note, 0, sizeof *note);
    note->valid = 1;
    note->ingress = model.ingress;
    note->compares = ++model.limit_compares;
    note->reason = reason;
    note->side_limit = side ? lookup->acct.sell_limit : lookup->acct.buy_limit;
    note->issuer_limit = lookup->issuer_limit;
    note->order.side = side;
    note->order.acct = order->acct;
    note->order.instr = order->instr;
    note->order.issuer = lookup->instr.issuer;
    note->order.qty = order->qty;
    note->order.price = order->price;
    note->order.settle = order->settle;
    note->order.notional = notional;
    memcpy(note->order.beat, model.beat, sizeof note->order.beat);
    if (reason == RSN_PASS)
        note->release_only =
            (u128)side_open + *released_side + notional > note->side_limit ||
            (u128)lookup->issuer_expo->open + *released_issuer + notional > note->issuer_limit;
    *released_side = 0;
    *released_issuer = 0;
}

static int order_verdict(uint64_t tick, uint64_t *principal, uint64_t *accrued)
{
    int handle = -1;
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
        if (reason == RSN_PASS || reason == RSN_ACCOUNT_LIMIT || reason == RSN_ISSUER_LIMIT)
            note_limit_compare(&lookup, notional, reason);
        if (reason == RSN_PASS && model.gate_x) {
            reason = take_handle(&handle);
            if (reason == RSN_PARITY) {
                *principal = 0;
                *accrued = 0;
            } else {
                note_handle_check(&lookup, handle, notional, reason == RSN_PASS);
            }
        }
        if (reason == RSN_PASS) {
            if (model.gate_x) {
                open_order(handle);
                model.last_handle = handle;
            }
            if (lookup.order.side)
                lookup.acct_expo->sell += notional;
            else
                lookup.acct_expo->buy += notional;
            lookup.issuer_expo->open += notional;
            level--;
            if (model.note.release_only)
                model.release_passes++;
        }
    }

    /* Every job with an in-range account writes its bucket back, a corrupt one as empty */
    if (bucket)
        write_bucket((int)lookup.order.acct, bucket->bad ? 0 : level, tick);
    return reason;
}

/* The pass as sent: in Gate-X the handle in bytes 40-41 and a CRC over the new bytes 0-59 */
static void stamp_beats(const uint64_t *beats)
{
    uint8_t bytes[8 * ORDER_BEATS];
    int i;
    for (i = 0; i < ORDER_BEATS; i++)
        model.pass_beat[i] = beats[i];
    if (model.last_handle < 0)
        return;
    model.pass_beat[5] = (model.pass_beat[5] & ~UINT64_C(0xFFFF)) | (uint64_t)model.last_handle;
    beats_to_bytes(model.pass_beat, bytes);
    model.pass_beat[7] = (model.pass_beat[7] & UINT64_C(0xFFFFFFFF)) |
                         (uint64_t)crc_update(0, bytes, 60) << 32;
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
    model.last_handle = -1;
    model.check.valid = 0;
    if (stored == 0)
        reason = RSN_FRAMING;
    else
        reason = rx_verdict();
    if (reason == RSN_PASS)
        reason = order_verdict(tick, &principal, &accrued);

    *is_pass = reason == RSN_PASS;
    stamp_beats(model.beat);
    model.check.ingress = model.ingress;
    *r0 = clid;
    *r1 = principal;
    *r2 = accrued;
    *r3 = (uint64_t)seq | ((uint64_t)(model.ingress & 0xFFFF) << 32) | ((uint64_t)stored << 48) |
          ((uint64_t)reason << 56);

    model.ingress++;
    model.beats = 0;
}

int sptr_m_msg_count(void) { return (int)model.ingress; }

/* PASS STAMPING */

int sptr_m_last_handle(void) { return model.last_handle; }

uint64_t sptr_m_pass_beat(int index)
{
    if (index < 0 || index >= ORDER_BEATS)
        return 0;
    return model.pass_beat[index];
}

/* EXECUTION REPORTS */

void sptr_m_rpt_beat(uint64_t data, int keep, int last)
{
    ensure_state();
    if (model.rbeats < REPORT_BEATS) {
        model.rbeat[model.rbeats] = data;
        model.rkeep[model.rbeats] = keep & 0xFF;
        model.rlast[model.rbeats] = last != 0;
    }
    model.rbeats++;
}

static int report_verdict(void)
{
    uint8_t bytes[8 * REPORT_BEATS];
    int type, i;

    if (model.rbeats != REPORT_BEATS || !model.rlast[REPORT_BEATS - 1])
        return XOUT_FRAMING;
    for (i = 0; i < REPORT_BEATS; i++)
        if (model.rkeep[i] != 0xFF)
            return XOUT_FRAMING;
    type = (int)(model.rbeat[0] & 0xFF);
    if (type < 0x11 || type > 0x14 || ((model.rbeat[0] >> 8) & 0xFF) != 32)
        return XOUT_FRAMING;
    for (i = 0; i < 8 * REPORT_BEATS; i++)
        bytes[i] = (uint8_t)(model.rbeat[i / 8] >> (8 * (i % 8)));
    if (crc_update(0, bytes, 28) != (uint32_t)(model.rbeat[3] >> 32))
        return XOUT_CRC;
    return -1;
}

/* Principal plus accrued of a report job; zero when the pricing is invalid */
static int price_report(const oot_t *entry, uint64_t qty, uint32_t price, uint64_t *amount)
{
    const entry_t *instr_entry;
    instr_t instr;
    uint32_t prev, next, start;
    uint64_t principal, accrued;
    int n, d;

    *amount = 0;
    if (entry->instr >= (uint32_t)model.size[TABLE_INSTR])
        return 0;
    instr_entry = &model.entries[TABLE_INSTR][entry->instr];
    instr = decode_instr(instr_entry);
    if (instr_entry->bad)
        return 0;
    if (!sptr_m_date_ok(entry->settle) || !sptr_m_date_ok(instr.maturity) ||
        !sptr_m_date_ok(instr.dated) || !sptr_m_date_ok(instr.first) || entry->settle < instr.dated)
        return 0;
    if (instr.conv > 4 || (instr.conv == 4 && entry->settle < instr.first))
        return 0;
    sptr_m_coupon_dates(entry->settle, instr.maturity, instr.freq_code, instr.eom, &prev, &next);
    start = entry->settle < instr.first ? instr.dated : prev;
    sptr_m_day_count(instr.conv, instr.freq_code, start, entry->settle, prev, next, &n, &d);
    sptr_m_amounts(qty, price, instr.coupon, n, d, &principal, &accrued);
    *amount = principal + accrued;
    return 1;
}

/* A report up to its classification: the open-order entry changes here and both jobs are
   priced with the instrument entry as it stands. A dropped report is counted and its outcome
   returned; a report that applies waits for sptr_m_rpt_apply and -1 is returned. */
int sptr_m_rpt_classify(void)
{
    pending_report_t report;
    oot_t *entry;
    uint64_t qty, after;
    uint32_t handle;
    int kind, outcome, ok_a, ok_b;

    ensure_state();
    outcome = report_verdict();
    model.rbeats = 0;
    if (outcome < 0) {
        handle = (uint32_t)(model.rbeat[0] >> 16) & 0xFFFF;
        if (!handle_ok((int)handle)) {
            outcome = XOUT_NOT_OPEN;
        } else if (model.oot[handle].bad) {
            /* a dropped closing type strands its handle, whose order the venue has closed */
            outcome = XOUT_ENTRY_PARITY;
            if ((model.rbeat[0] & 0xFF) != 0x12)
                model.lost++;
        } else if (!model.oot[handle].open)
            outcome = XOUT_NOT_OPEN;
    }
    if (outcome >= 0) {
        model.xcount[outcome]++;
        return outcome;
    }
    if (model.pending_count >= PENDING_MAX)
        return -2;

    entry = &model.oot[handle];
    kind = (int)(model.rbeat[0] & 0xFF) - 0x11;
    qty = model.rbeat[1] & ((UINT64_C(1) << 40) - 1);
    memset(&report, 0, sizeof report);
    report.handle = (int)handle;
    report.side = entry->side;
    report.acct = entry->acct;
    report.issuer = entry->issuer;
    report.fill = kind == RPT_FILL || kind == RPT_PARTIAL;
    if (!report.fill)
        qty = 0;
    if (report.fill && qty > entry->remaining) {
        report.outcome = XOUT_OVERFILL;
        report.closing = 1;
    } else if (kind == RPT_FILL) {
        report.outcome = XOUT_FILL;
        report.closing = 1;
    } else if (kind == RPT_PARTIAL) {
        report.outcome = XOUT_PARTIAL;
        report.closing = qty == entry->remaining;
    } else {
        report.outcome = kind == RPT_CANCEL ? XOUT_CANCEL : XOUT_VENUE_REJECT;
        report.closing = 1;
    }
    after = report.closing ? 0 : entry->remaining - qty;

    ok_a = price_report(entry, qty, (uint32_t)(model.rbeat[0] >> 32), &report.amount_a);
    ok_b = price_report(entry, after, entry->price, &report.amount_b);
    report.price_ok = ok_a && ok_b;

    entry->remaining = after;
    if (report.closing)
        entry->open = 0;
    model.pending[(model.pending_head + model.pending_count) % PENDING_MAX] = report;
    model.pending_count++;
    return -1;
}

int sptr_m_rpt_pending(void) { return model.pending_count; }

static uint64_t subtract_saturating(uint64_t value, uint64_t amount)
{
    return amount > value ? 0 : value - amount;
}

static uint64_t book_filled(uint64_t value, uint64_t amount, int sell)
{
    s128 sum = (s128)(int64_t)value + (sell ? -(s128)amount : (s128)amount);
    if (sum > (s128)INT64_MAX)
        return (uint64_t)INT64_MAX;
    if (sum < (s128)INT64_MIN)
        return (uint64_t)INT64_MIN;
    return (uint64_t)(int64_t)sum;
}

/* The exposure stage of the oldest classified report: reservation, release, filled net and
   the handle's return. Returns its outcome, which is also counted. */
int sptr_m_rpt_apply(void)
{
    pending_report_t *report;
    state_word_t *reservation;
    uint64_t new_reservation, release = 0;
    int expo_bad = 0, outcome;

    ensure_state();
    if (model.pending_count == 0)
        return -1;
    report = &model.pending[model.pending_head];
    model.pending_head = (model.pending_head + 1) % PENDING_MAX;
    model.pending_count--;

    reservation = &model.reservation[report->handle];
    if (report->closing)
        new_reservation = report->price_ok ? report->amount_b : 0;
    else
        new_reservation = report->price_ok ? report->amount_b : reservation->value;
    if (reservation->bad) {
        expo_bad = 1;
        if (report->closing || report->price_ok) {
            reservation->value = new_reservation;
            reservation->bad = 0;
        }
    } else if (reservation->value >= new_reservation) {
        release = reservation->value - new_reservation;
        reservation->value = new_reservation;
    }

    if (report->acct < (uint32_t)model.size[TABLE_ACCT]) {
        acct_expo_t *word = &model.acct_expo[report->acct];
        state_word_t *net = &model.filled_net[report->acct];
        uint64_t *side_word = report->side ? &word->sell : &word->buy;
        if (word->bad) {
            expo_bad = 1;
        } else {
            model.released_acct[2 * report->acct + (report->side ? 1u : 0u)] +=
                *side_word - subtract_saturating(*side_word, release);
            *side_word = subtract_saturating(*side_word, release);
        }
        if (net->bad)
            expo_bad = 1;
        else if (report->price_ok && report->fill)
            net->value = book_filled(net->value, report->amount_a, report->side);
    }
    if (report->issuer < (uint32_t)model.size[TABLE_ISSUER]) {
        issuer_expo_t *word = &model.issuer_expo[report->issuer];
        if (word->bad) {
            expo_bad = 1;
        } else {
            model.released_issuer[report->issuer] +=
                word->open - subtract_saturating(word->open, release);
            word->open = subtract_saturating(word->open, release);
        }
    }

    if (report->closing)
        push_handle(report->handle);
    outcome = expo_bad ? XOUT_EXPO_PARITY : !report->price_ok ? XOUT_UNPRICED : report->outcome;
    model.xcount[outcome]++;
    return outcome;
}

/* GATE-X STATE */

void sptr_m_inject_free(void)
{
    ensure_state();
    model.inject_free = 1;
}

void sptr_m_rsv(int handle, uint64_t *value, int *perr)
{
    *value = 0;
    *perr = 0;
    ensure_state();
    if (!handle_ok(handle))
        return;
    *value = model.reservation[handle].value;
    *perr = model.reservation[handle].bad;
}

void sptr_m_fnet(int acct, uint64_t *value, int *perr)
{
    *value = 0;
    *perr = 0;
    ensure_state();
    if (!model.gate_x || acct < 0 || acct >= model.size[TABLE_ACCT])
        return;
    *value = model.filled_net[acct].value;
    *perr = model.filled_net[acct].bad;
}

int sptr_m_free_count(void) { return model.free_count; }

int sptr_m_free_handle(int position)
{
    if (position < 0 || position >= model.free_count)
        return -1;
    return model.free_list[(model.free_head + position) % model.handles].handle;
}

int sptr_m_free_bad(int position)
{
    if (position < 0 || position >= model.free_count)
        return 0;
    return model.free_list[(model.free_head + position) % model.handles].bad;
}

int sptr_m_lost(void) { return model.lost; }

int sptr_m_lost_position(void) { return model.lost_position; }

int sptr_m_free_overflow(void) { return model.free_overflow; }

uint32_t sptr_m_xcount(int outcome)
{
    if (outcome < 0 || outcome >= XOUT_COUNT)
        return 0;
    return model.xcount[outcome];
}

/* Turn the verdict of message ingress, the last order that passed every check but the
   handle, to the other side: a pass gives its handle back to the head of the list and undoes
   its booking, and a NO_HANDLE takes the head. Returns the new reason, or -1 when that order
   is not the last one or the list does not allow it. */
int sptr_m_order_flip(int ingress)
{
    handle_check_t *check = &model.check;
    bucket_t *bucket;
    acct_expo_t *expo;
    issuer_expo_t *issuer;

    if (!model.gate_x || !check->valid || check->ingress != (uint32_t)ingress)
        return -1;
    bucket = &model.buckets[check->acct];
    expo = &model.acct_expo[check->acct];
    issuer = &model.issuer_expo[check->issuer];
    if (check->passed) {
        if (model.free_count >= model.handles)
            return -1;
        model.free_head = (model.free_head + model.handles - 1) % model.handles;
        model.free_list[model.free_head].handle = check->handle;
        model.free_list[model.free_head].bad = 0;
        model.free_count++;
        model.oot[check->handle] = check->old_entry;
        model.reservation[check->handle] = check->old_reservation;
        if (check->side)
            expo->sell -= check->notional;
        else
            expo->buy -= check->notional;
        issuer->open -= check->notional;
        bucket->level = (bucket->level + 1) & 0xFFFF;
        check->passed = 0;
        if (model.note.valid && model.note.ingress == check->ingress && model.note.release_only)
            model.release_passes--;
        model.last_handle = -1;
        stamp_beats(check->beat);
        return RSN_NO_HANDLE;
    }
    if (model.free_count == 0 || model.free_list[model.free_head].bad || bucket->level == 0)
        return -1;
    check->handle = pop_handle().handle;
    check->old_entry = model.oot[check->handle];
    check->old_reservation = model.reservation[check->handle];
    open_entry(check, check->handle);
    if (check->side)
        expo->sell += check->notional;
    else
        expo->buy += check->notional;
    issuer->open += check->notional;
    bucket->level--;
    check->passed = 1;
    if (model.note.valid && model.note.ingress == check->ingress && model.note.release_only)
        model.release_passes++;
    model.last_handle = check->handle;
    stamp_beats(check->beat);
    return RSN_PASS;
}

/* Reasons the last order could have had, had it seen the releases of the first k classified
   reports, for k from 1 to reports, as a mask of reason codes other than its own. Only an order
   rejected at its limit compares has any, because a release only lowers a word. */
uint32_t sptr_m_order_window(int reports)
{
    limit_note_t *note = &model.note;
    const handle_check_t *order = &note->order;
    const acct_expo_t *acct_word;
    const issuer_expo_t *issuer_word;
    uint64_t side_open, issuer_open, value[WINDOW_REPORTS];
    int handle[WINDOW_REPORTS], count = 0, k, i, reason;
    uint32_t mask = 0;

    ensure_state();
    if (!model.gate_x || !note->valid || note->ingress + 1 != model.ingress ||
        note->compares != model.limit_compares || note->reason == RSN_PASS)
        return 0;
    acct_word = &model.acct_expo[order->acct];
    issuer_word = &model.issuer_expo[order->issuer];
    side_open = order->side ? acct_word->sell : acct_word->buy;
    issuer_open = issuer_word->open;
    for (k = 0; k < reports && k < model.pending_count && k < WINDOW_REPORTS; k++) {
        const pending_report_t *report = &model.pending[(model.pending_head + k) % PENDING_MAX];
        const state_word_t *reservation = &model.reservation[report->handle];
        uint64_t held, after, release = 0;

        /* two reports of one handle in the window see each other's reservation */
        for (i = 0; i < count && handle[i] != report->handle; i++)
            ;
        if (i == count) {
            handle[count] = report->handle;
            value[count++] = reservation->value;
        }
        held = value[i];
        if (report->closing)
            after = report->price_ok ? report->amount_b : 0;
        else
            after = report->price_ok ? report->amount_b : held;
        if (reservation->bad) {
            if (report->closing || report->price_ok)
                value[i] = after;
        } else if (held >= after) {
            release = held - after;
            value[i] = after;
        }

        if (report->acct == order->acct && report->side == order->side && !acct_word->bad)
            side_open = subtract_saturating(side_open, release);
        if (report->issuer == order->issuer && !issuer_word->bad)
            issuer_open = subtract_saturating(issuer_open, release);
        if ((u128)side_open + order->notional > note->side_limit)
            reason = RSN_ACCOUNT_LIMIT;
        else if ((u128)issuer_open + order->notional > note->issuer_limit)
            reason = RSN_ISSUER_LIMIT;
        else if (model.free_count == 0)
            reason = RSN_NO_HANDLE;
        else if (model.free_list[model.free_head].bad)
            reason = RSN_PARITY;
        else
            reason = RSN_PASS;
        if (reason != note->reason)
            mask |= 1u << reason;
    }
    note->alternatives = mask;
    return mask;
}

/* Decide the last order again with reason, one of those sptr_m_order_window gave. A pass takes
   the head of the list and books its notional on the words as they now stand. Returns the
   reason, or -1 when another order has reached its limit compares since, or the list no longer
   allows it. */
int sptr_m_order_window_take(int ingress, int reason)
{
    limit_note_t *note = &model.note;
    const handle_check_t *order = &note->order;
    acct_expo_t *acct_word;
    bucket_t *bucket;
    int handle;

    ensure_state();
    if (!note->valid || note->ingress != (uint32_t)ingress ||
        note->compares != model.limit_compares || reason < 0 || reason > 31 ||
        !((note->alternatives >> reason) & 1u))
        return -1;
    if (reason != RSN_PASS) {
        note->valid = 0;
        return reason;
    }
    if (model.free_count == 0 || model.free_list[model.free_head].bad)
        return -1;
    note->valid = 0;
    handle = pop_handle().handle;
    open_entry(order, handle);
    acct_word = &model.acct_expo[order->acct];
    bucket = &model.buckets[order->acct];
    if (order->side)
        acct_word->sell += order->notional;
    else
        acct_word->buy += order->notional;
    model.issuer_expo[order->issuer].open += order->notional;
    bucket->level = (bucket->level + 0xFFFFu) & 0xFFFFu;
    model.released_acct[2 * order->acct + (uint32_t)order->side] = 0;
    model.released_issuer[order->issuer] = 0;
    model.release_passes++;
    model.check.valid = 0;
    model.last_handle = handle;
    stamp_beats(order->beat);
    return RSN_PASS;
}

uint32_t sptr_m_release_passes(void) { return model.release_passes; }

uint32_t sptr_m_limit_compares(void) { return model.limit_compares; }
