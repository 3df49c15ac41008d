/* ==========================================================================
 * kg_time_model.c : measurement and time unit reference model
 * ========================================================================== */

#include "kg_time_model.h"
#include "kg_channel.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define CHANNELS_MAX     128
#define TICS_MAX         1024
#define DEFERRED_MAX     512
#define TIMEBASE_MAX     64
#define EDGES_MAX        65536
#define SETTINGS_MAX     64

#define TIC_GRID         8
#define TIC_SPACING      8192
#define TIC_LEAD         64
#define TIC_PENDING_MAX  2
#define TIC_RESTART_SLACK 16

/* 64 core cycles are 9.2 ADC periods. The margin also covers the span of
 * the START's write, which the caller times by its response. */
#define START_WINDOW     16

#define PPS_PERIOD_MIN   64
#define PPS_CROSSING     16
#define PPS_STEP_LEAD    16
#define PPS_RESET_TAKE   16
#define ADC_RESET_TAKE   32
#define FIFO_CLOSED      8
#define EVENT_CROSSING   4
#define DROP_SATURATE    65535u

#define ACT_NO           0
#define ACT_YES          1
#define ACT_MAYBE        2

#define EDGE_QUEUED      0
#define EDGE_RECEIVED    1
#define EDGE_DROPPED     2
#define EDGE_LOST        3
#define EDGE_OPTIONAL    4

#define STOP_OVERRUN     2

static const unsigned band_decimation[3] = {4, 8, 2};

/* ==========================================================================
 * Types
 * ========================================================================== */

typedef unsigned long long count_t;

typedef struct {
    count_t low;
    count_t high;
} span_t;

typedef struct {
    count_t       serial;
    span_t        count;
    int           fixed;
    span_t        set_at;
    int           completed;
    int           abort_possible;
    int           abort_sure;
    int           records;
    int           not_latched;
    signed char   activity[CHANNELS_MAX];
    unsigned char band[CHANNELS_MAX];
    count_t       start[CHANNELS_MAX];
    unsigned char have[CHANNELS_MAX];
    unsigned char unlatched[CHANNELS_MAX];
    unsigned char restart_stopped[CHANNELS_MAX];
} tic_t;

typedef struct {
    int      tic;
    int      channel;
    unsigned words[KGT_RECORD_WORDS];
} deferred_t;

typedef struct {
    int     restarts;
    count_t c0;
    int     aborted_until;
    int     seen;
} timebase_t;

typedef struct {
    count_t number;
    span_t  count;
    int     state;
    int     after_reset;
} edge_t;

typedef struct {
    int      reg;
    unsigned value;
    count_t  response;
    count_t  arrival;
} setting_t;

typedef struct {
    count_t  number;
    count_t  count;
    unsigned qerr;
    int      state;
} pps_record_t;

/* ==========================================================================
 * State
 * ========================================================================== */

static int errors;
static int records_by_kind[16];
static int num_channels = CHANNELS_MAX;

static struct {
    int        open;
    int        periodic;
    unsigned   period_reg;
    int        armed;
    span_t     armed_count;
    span_t     arm_latest;
    int        have_previous;
    span_t     previous;
    span_t     latest;
    int        have_latest;
    count_t    serial;
    int        refused;

    /* A TIC whose refusal hangs on a completion, waiting for the caller */
    int        open_attempt;
    int        open_armed;
    span_t     open_count;
    span_t     open_set_at;
    span_t     open_due;

    tic_t     *tics;
    int        tic_count;
    int        first_open;

    int        have_start[CHANNELS_MAX];
    count_t    start_count[CHANNELS_MAX];
    int        have_stop[CHANNELS_MAX];
    count_t    stop_count[CHANNELS_MAX];
    int        restart_stopping[CHANNELS_MAX];
    int        last_tic[CHANNELS_MAX];

    deferred_t deferred[DEFERRED_MAX];
    int        deferred_count;

    timebase_t timebase[TIMEBASE_MAX];
    int        timebase_count;
    int        timebase_first;
} tic;

static struct {
    int      enable;
    count_t  enable_response;
    int      have_enable_write;
    count_t  number;
    edge_t  *edges;
    int      count;
    int      first;
    int      optional;
} event_state;

static struct {
    int          armed;
    int          enable;
    int          skipping;
    count_t      whole;
    uint32_t     fraction;
    uint32_t     period;
    uint32_t     period_fraction;
    uint32_t     width;
    int64_t      steps_after;
    count_t      steps_after_edge;
    count_t      fall_at;
    int          high;

    /* Registers as the core holds them */
    unsigned     reg_ctrl;
    unsigned     reg_period;
    unsigned     reg_fraction;
    unsigned     reg_width;
    unsigned     reg_start_low;

    setting_t    settings[SETTINGS_MAX];
    int          setting_count;

    count_t      next;
    int          synced;
    count_t      relax_until;
    int          relax;
    count_t      relax_out_until;
    int          relax_out;
    int          checked_edges;
    int          core_in_reset;
    int          release_pending;
    count_t      release_at;
    count_t      fifo_closed_until;

    count_t      number;
    pps_record_t *records;
    int          record_count;
    int          first;

    unsigned     last_qerr[PPS_CROSSING];
    int          last_valid[PPS_CROSSING];
} pps;

/* ==========================================================================
 * Helpers
 * ========================================================================== */

static void model_error(const char *format, ...)
{
    va_list args;

    errors++;
    fprintf(stderr, "kg_time: ");
    va_start(args, format);
    vfprintf(stderr, format, args);
    va_end(args);
    fprintf(stderr, "\n");
}

static void words_print(const char *what, const unsigned *words)
{
    int w;

    fprintf(stderr, "kg_time:   %-6s", what);
    for (w = 0; w < KGT_RECORD_WORDS; w++)
        fprintf(stderr, " %08x", words[w]);
    fprintf(stderr, "\n");
}

static int words_compare(const char *what, const unsigned *got, const unsigned *want)
{
    if (memcmp(got, want, KGT_RECORD_WORDS * sizeof(unsigned)) == 0)
        return 0;
    model_error("%s differs from the model", what);
    words_print("ring", got);
    words_print("model", want);
    return 1;
}

static count_t ceil8(count_t value)
{
    return (value + TIC_GRID - 1) & ~(count_t)(TIC_GRID - 1);
}

static count_t max_count(count_t a, count_t b)
{
    return a > b ? a : b;
}

static span_t span_of(count_t low, count_t high)
{
    span_t span;

    span.low = low;
    span.high = high;
    return span;
}

static count_t record_count(const unsigned *words)
{
    return (count_t)words[1] | ((count_t)words[2] << 32);
}

static void record_header(unsigned *words, int kind, int number)
{
    memset(words, 0, KGT_RECORD_WORDS * sizeof(unsigned));
    words[0] = (unsigned)kind | ((unsigned)(number & 0xFF) << 16);
}

/* The channel model is linked only by the tests that run channels */
#pragma weak kgm_chan_tic_state

static int channel_state(int channel, count_t tic_count, unsigned *fields)
{
    if (!kgm_chan_tic_state) {
        memset(fields, 0, KGT_RECORD_WORDS * sizeof(unsigned));
        return 0;
    }
    return kgm_chan_tic_state(channel, tic_count, fields);
}

/* ==========================================================================
 * TIC: generation
 * ========================================================================== */

static count_t tic_period(void)
{
    return max_count(ceil8(tic.period_reg), TIC_SPACING);
}

static int tic_number_of(count_t serial)
{
    return (int)(serial & 0xFF);
}

/* Pending TICs as a span: a TIC whose count lies ahead of L cannot have
 * completed, one whose completion the caller has not seen may have. */
static void tic_pending(span_t latest, int *sure, int *maybe)
{
    int k;

    *sure = 0;
    *maybe = 0;
    for (k = tic.first_open; k < tic.tic_count; k++) {
        const tic_t *t = &tic.tics[k];
        if (t->completed)
            continue;
        (*maybe)++;
        if (!t->abort_possible && t->count.low > latest.high)
            (*sure)++;
    }
}

static void tic_snapshot(tic_t *t)
{
    unsigned fields[KGT_RECORD_WORDS];
    int c;

    for (c = 0; c < num_channels; c++) {
        int active;
        int started;

        channel_state(c, t->count.low, fields);
        active = (int)(fields[3] & 1u);
        started = (int)((fields[3] >> 1) & 1u);
        t->band[c] = (unsigned char)fields[0];
        t->start[c] = (count_t)fields[1] | ((count_t)fields[2] << 32);
        t->have[c] = 0;
        t->restart_stopped[c] = 0;
        if (!started) {
            t->activity[c] = ACT_NO;
        } else if (tic.restart_stopping[c]) {
            t->activity[c] = ACT_MAYBE;
            t->restart_stopped[c] = 1;
        } else if (tic.have_start[c] && tic.start_count[c] + START_WINDOW >= t->set_at.low &&
                   tic.start_count[c] <= t->set_at.high + START_WINDOW) {
            t->activity[c] = ACT_MAYBE;
        } else if (active) {
            t->activity[c] = ACT_YES;
        } else if (tic.have_stop[c] && tic.stop_count[c] < t->set_at.low &&
                   (!tic.have_start[c] || tic.stop_count[c] > tic.start_count[c])) {
            t->activity[c] = ACT_NO;
        } else {
            t->activity[c] = ACT_MAYBE;
        }
    }
}

/* 0 not pending, ACT_YES or ACT_MAYBE, once the count is fixed */
static int tic_pending_kind(const tic_t *t, int c)
{
    count_t sample;

    if (t->activity[c] == ACT_NO)
        return ACT_NO;
    sample = t->count.low / band_decimation[t->band[c] & 3];
    if (t->start[c] > sample)
        return ACT_NO;
    return t->activity[c];
}

static void tic_set(span_t count, span_t set_at)
{
    tic_t *t;

    if (tic.tic_count == TICS_MAX) {
        model_error("more than %d TICs in one run", TICS_MAX);
        return;
    }
    t = &tic.tics[tic.tic_count++];
    memset(t, 0, sizeof(*t));
    t->serial = ++tic.serial;
    t->count = count;
    t->fixed = count.low == count.high;
    t->set_at = set_at;
    tic_snapshot(t);
    tic.have_previous = 1;
    tic.previous = count;
}

/* Effects of a set or refused armed TIC on the armed state */
static void tic_armed_done(int set, span_t count, span_t due, span_t latest)
{
    count_t period = tic_period();

    if (!tic.periodic) {
        tic.armed = 0;
        return;
    }
    if (set)
        tic.armed_count = span_of(count.low + period, count.high + period);
    else
        tic.armed_count = span_of(due.low + period, due.high + period);
    tic.arm_latest = latest;
}

static span_t tic_due(void)
{
    span_t due = tic.armed_count;

    if (tic.have_previous) {
        due.low = max_count(due.low, tic.previous.low + TIC_SPACING);
        due.high = max_count(due.high, tic.previous.high + TIC_SPACING);
    }
    return due;
}

/* Decides a TIC from the pending span, or leaves it open for the caller */
static int tic_attempt(int armed, span_t count, span_t set_at, span_t due, span_t latest)
{
    int sure;
    int maybe;

    tic_pending(latest, &sure, &maybe);
    if (sure >= TIC_PENDING_MAX) {
        tic.refused = 1;
        if (armed)
            tic_armed_done(0, count, due, latest);
        return KGT_TIC_REFUSED;
    }
    if (maybe >= TIC_PENDING_MAX) {
        tic.open_attempt = 1;
        tic.open_armed = armed;
        tic.open_count = count;
        tic.open_set_at = set_at;
        tic.open_due = due;
        return KGT_TIC_OPEN;
    }
    tic_set(count, set_at);
    if (armed)
        tic_armed_done(1, count, due, latest);
    return KGT_TIC_SET;
}

int kgt_tic_latest(count_t low, count_t high)
{
    span_t due;
    span_t count;
    count_t from;
    count_t to;

    tic.latest = span_of(low, high);
    tic.have_latest = 1;
    if (tic.open_attempt || !tic.open || !tic.armed)
        return KGT_TIC_SET;

    due = tic_due();
    if (low + TIC_LEAD < due.high)
        return KGT_TIC_SET;

    /* Armed well ahead, the TIC is set as L reaches D - 64 and lands on D */
    if (due.low >= TIC_LEAD && due.low - TIC_LEAD > tic.arm_latest.high) {
        count = due;
        from = due.low - TIC_LEAD;
        to = due.high - TIC_LEAD + 8;
    } else {
        from = tic.arm_latest.low;
        to = max_count(tic.arm_latest.high, due.high >= TIC_LEAD ? due.high - TIC_LEAD : 0);
        count = span_of(ceil8(max_count(due.low, from + TIC_LEAD)),
                        ceil8(max_count(due.high, to + TIC_LEAD)));
        to += 8;
    }
    return tic_attempt(1, count, span_of(from, to), due, tic.latest);
}

int kgt_tic_now(count_t low, count_t high)
{
    span_t count;

    if (tic.open_attempt) {
        model_error("set-up: TIC_NOW while an earlier TIC is still open");
        return KGT_TIC_REFUSED;
    }
    if (!tic.open) {
        tic.refused = 1;
        return KGT_TIC_REFUSED;
    }
    if (tic.armed) {
        span_t due = tic_due();
        if (high + TIC_LEAD >= due.low && low + TIC_LEAD < due.high)
            model_error("set-up: TIC_NOW while an armed TIC may or may not have fallen due");
    }
    count = span_of(ceil8(low + TIC_LEAD), ceil8(high + TIC_LEAD));
    if (tic.have_previous) {
        count.low = ceil8(max_count(low + TIC_LEAD, tic.previous.low + TIC_SPACING));
        count.high = ceil8(max_count(high + TIC_LEAD, tic.previous.high + TIC_SPACING));
    }
    return tic_attempt(0, count, span_of(low, high + 8), span_of(0, 0), span_of(low, high));
}

void kgt_tic_outcome(int set)
{
    if (!tic.open_attempt) {
        model_error("TIC outcome given with no TIC open");
        return;
    }
    tic.open_attempt = 0;
    if (set) {
        tic_set(tic.open_count, tic.open_set_at);
    } else {
        tic.refused = 1;
    }
    if (tic.open_armed)
        tic_armed_done(set, tic.open_count, tic.open_due, tic.latest);
}

int kgt_tic_open_number(void)
{
    return tic_number_of(tic.serial + 1);
}

int kgt_tic_number(void)
{
    return tic_number_of(tic.serial);
}

int kgt_tic_channel(int number, int channel)
{
    int k;

    if (channel < 0 || channel >= num_channels)
        return -1;
    for (k = tic.tic_count - 1; k >= 0; k--) {
        const tic_t *t = &tic.tics[k];
        if (tic_number_of(t->serial) != number)
            continue;
        return (t->fixed ? tic_pending_kind(t, channel) : ACT_MAYBE) | (t->have[channel] << 2) |
               (t->unlatched[channel] << 3);
    }
    return -1;
}

void kgt_tic_arm(count_t next, count_t low, count_t high)
{
    tic.armed = 1;
    tic.armed_count = span_of(ceil8(next), ceil8(next));
    tic.arm_latest = span_of(low, high);
}

void kgt_tic_periodic(int on)
{
    tic.periodic = on != 0;
}

void kgt_tic_period(unsigned period)
{
    tic.period_reg = period;
}

void kgt_tic_status(int *armed, int *number, int *pending_low, int *pending_high)
{
    span_t latest = tic.have_latest ? tic.latest : span_of(0, 0);

    *armed = tic.armed;
    *number = tic_number_of(tic.serial);
    tic_pending(latest, pending_low, pending_high);
}

void kgt_tic_close(void)
{
    tic.open = 0;
}

void kgt_timebase_restart(count_t c0, int restarts)
{
    timebase_t *entry;
    int k;

    for (k = 0; k < num_channels; k++) {
        unsigned fields[KGT_RECORD_WORDS];
        channel_state(k, 0, fields);
        if (fields[3] & 1u)
            tic.restart_stopping[k] = 1;
    }
    for (k = tic.first_open; k < tic.tic_count; k++) {
        tic_t *t = &tic.tics[k];
        if (t->completed)
            continue;
        t->abort_possible = 1;
        if (!tic.have_latest || t->count.low > tic.latest.high)
            t->abort_sure = 1;
    }
    tic.have_previous = 0;
    if (tic.periodic && tic.armed)
        tic.armed_count = span_of(c0, c0);
    tic.arm_latest = span_of(c0, c0 + TIC_RESTART_SLACK);
    tic.open = 1;
    tic.latest = span_of(c0, c0);

    if (tic.timebase_count == TIMEBASE_MAX) {
        model_error("more than %d restarts in one run", TIMEBASE_MAX);
        return;
    }
    entry = &tic.timebase[tic.timebase_count++];
    entry->restarts = restarts;
    entry->c0 = c0;
    entry->aborted_until = tic.tic_count;
    entry->seen = 0;
}

void kgt_core_reset(void)
{
    free(tic.tics);
    memset(&tic, 0, sizeof(tic));
    tic.tics = (tic_t *)calloc(TICS_MAX, sizeof(tic_t));
    if (!tic.tics) {
        fprintf(stderr, "kg_time: out of memory\n");
        exit(2);
    }
}

void kgt_channel_start(int channel, count_t count)
{
    unsigned fields[KGT_RECORD_WORDS];
    int k;

    if (channel < 0 || channel >= CHANNELS_MAX)
        return;
    tic.have_start[channel] = 1;
    tic.start_count[channel] = count;
    tic.restart_stopping[channel] = 0;

    /* A START just after a TIC was set may count for it */
    for (k = tic.first_open; k < tic.tic_count; k++) {
        tic_t *t = &tic.tics[k];
        if (t->completed || t->set_at.high + START_WINDOW < count)
            continue;
        channel_state(channel, t->count.low, fields);
        t->band[channel] = (unsigned char)fields[0];
        t->start[channel] = (count_t)fields[1] | ((count_t)fields[2] << 32);
        t->activity[channel] = ACT_MAYBE;
    }
}

void kgt_channel_stop_seen(int channel, count_t count)
{
    if (channel < 0 || channel >= CHANNELS_MAX)
        return;
    tic.have_stop[channel] = 1;
    tic.stop_count[channel] = count;
    tic.restart_stopping[channel] = 0;
}

/* ==========================================================================
 * TIC: records
 * ========================================================================== */

static int tic_find(int number)
{
    int k;

    for (k = tic.first_open; k < tic.tic_count; k++) {
        if (!tic.tics[k].completed && tic_number_of(tic.tics[k].serial) == number)
            return k;
    }
    return -1;
}

static void tic_fix(tic_t *t, count_t value)
{
    if (t->fixed) {
        if (value != t->count.low) {
            model_error("TIC %d has count %llu in one record and %llu in another",
                        tic_number_of(t->serial), t->count.low, value);
        }
        return;
    }
    if (value % TIC_GRID != 0 || value < t->count.low || value > t->count.high) {
        model_error("TIC %d at count %llu, the model allows %llu to %llu on the grid of 8",
                    tic_number_of(t->serial), value, t->count.low, t->count.high);
    }
    t->count = span_of(value, value);
    t->fixed = 1;
    if (t == &tic.tics[tic.tic_count - 1])
        tic.previous = t->count;
}

/* Compares a latch record. Returns 0 when compared, 1 when the channel
 * model has not reached the TIC sample yet. */
static int latch_compare(int index, int channel, const unsigned *words)
{
    const tic_t *t = &tic.tics[index];
    unsigned fields[KGT_RECORD_WORDS];
    unsigned want[KGT_RECORD_WORDS];
    count_t sample;
    count_t stop_next;
    int result;
    int band;
    char what[96];

    /* A channel that a restart stopped before its stop record came cannot
     * have latched, and its run in the channel model is the old one. */
    if (t->restart_stopped[channel]) {
        result = 2;
        fields[0] = t->band[channel];
        fields[13] = 0;
    } else {
        result = channel_state(channel, t->count.low, fields);
    }
    band = (int)(fields[0] & 3u);
    if (result < 0)
        return 1;

    record_header(want, KGT_KIND_TIC_LATCH, tic_number_of(t->serial));
    want[0] |= ((unsigned)band << 4) | ((unsigned)channel << 6);
    want[1] = (unsigned)t->count.low;
    want[2] = (unsigned)(t->count.low >> 32);
    snprintf(what, sizeof(what), "latch record of channel %d for TIC %d (count %llu)", channel,
             tic_number_of(t->serial), t->count.low);

    switch (result) {
    case 1:
        want[3] = fields[4];
        want[4] = (fields[5] & 0x1FFu) | ((fields[6] & 0x3FFFu) << 10) |
                  ((fields[7] & 0x7Fu) << 24);
        want[5] = fields[8];
        want[6] = fields[9];
        want[7] = fields[10];
        want[8] = fields[11];
        want[9] = fields[12];
        break;
    case 2:
        want[0] |= 1u << 24;
        sample = t->count.low / band_decimation[band];
        stop_next = (count_t)fields[14] | ((count_t)fields[15] << 32);

        /* An overrun in the block of the TIC sample allows either record */
        if (fields[13] == STOP_OVERRUN && (stop_next >> 10) == (sample >> 10) &&
            !((words[0] >> 24) & 1u)) {
            fprintf(stderr, "kg_time: %s latched before an overrun, fields not compared\n", what);
            return 0;
        }
        break;
    default:
        model_error("%s, but the channel model has the channel starting after its TIC sample",
                    what);
        words_print("ring", words);
        return 0;
    }
    words_compare(what, words, want);
    return 0;
}

static void latch_record(const unsigned *words)
{
    int number = (int)((words[0] >> 16) & 0xFFu);
    int channel = (int)((words[0] >> 6) & 0x7Fu);
    int not_latched = (int)((words[0] >> 24) & 1u);
    int index = tic_find(number);
    tic_t *t;
    int kind;
    int k;

    if (index < 0) {
        model_error("latch record of channel %d for TIC %d, which is not pending", channel,
                    number);
        words_print("ring", words);
        return;
    }
    t = &tic.tics[index];
    tic_fix(t, record_count(words));
    if (channel >= num_channels) {
        model_error("latch record of channel %d, past the channel count", channel);
        return;
    }
    kind = tic_pending_kind(t, channel);
    if (kind == ACT_NO) {
        model_error("latch record of channel %d for TIC %d (count %llu), a channel that is not "
                    "pending on it", channel, number, t->count.low);
        words_print("ring", words);

        /* Kept, so that the completion is compared with the records as
         * written and the test can see which channel wrote one */
        t->have[channel] = 1;
        t->unlatched[channel] = (unsigned char)not_latched;
        t->records++;
        t->not_latched |= not_latched;
        return;
    }
    if (t->have[channel]) {
        model_error("second latch record of channel %d for TIC %d", channel, number);
        return;
    }
    for (k = tic.first_open; k < index; k++) {
        const tic_t *older = &tic.tics[k];
        if (!older->completed && !older->abort_possible && older->fixed &&
            tic_pending_kind(older, channel) == ACT_YES && !older->have[channel]) {
            model_error("channel %d wrote its latch for TIC %d before that for TIC %d", channel,
                        number, tic_number_of(older->serial));
        }
    }
    t->have[channel] = 1;
    t->unlatched[channel] = (unsigned char)not_latched;
    t->records++;
    t->not_latched |= not_latched;
    tic.last_tic[channel] = index;

    if (latch_compare(index, channel, words)) {
        deferred_t *entry;
        if (tic.deferred_count == DEFERRED_MAX) {
            model_error("more than %d latch records wait for the channel model", DEFERRED_MAX);
            return;
        }
        entry = &tic.deferred[tic.deferred_count++];
        entry->tic = index;
        entry->channel = channel;
        memcpy(entry->words, words, sizeof(entry->words));
    }
}

static void done_record(const unsigned *words)
{
    int number = (int)((words[0] >> 16) & 0xFFu);
    int stopped = (int)(words[3] & 1u);
    int aborted = (int)((words[3] >> 1) & 1u);
    int latches = (int)((words[3] >> 8) & 0xFFu);
    unsigned want[KGT_RECORD_WORDS];
    unsigned masked[KGT_RECORD_WORDS];
    char what[96];
    tic_t *t;
    int c;

    while (tic.first_open < tic.tic_count && tic.tics[tic.first_open].completed)
        tic.first_open++;
    if (tic.first_open == tic.tic_count) {
        model_error("completion of TIC %d with no TIC pending", number);
        words_print("ring", words);
        return;
    }
    t = &tic.tics[tic.first_open];
    if (tic_number_of(t->serial) != number) {
        model_error("completion of TIC %d while TIC %d is the oldest pending", number,
                    tic_number_of(t->serial));
        words_print("ring", words);
        return;
    }
    tic_fix(t, record_count(words));

    if (aborted && !t->abort_possible)
        model_error("TIC %d completed as aborted with no restart since it was set", number);
    if (!aborted && t->abort_sure)
        model_error("TIC %d completed normally, but a restart came before its count", number);
    if (!aborted) {
        for (c = 0; c < num_channels; c++) {
            if (tic_pending_kind(t, c) == ACT_YES && !t->have[c]) {
                model_error("TIC %d completed with no latch record from pending channel %d",
                            number, c);
            }
        }
    }

    /* Whether the channels stopped by the restart set bit 96 of an aborted
     * TIC is not specified, so that bit is only checked one way there. */
    record_header(want, KGT_KIND_TIC_DONE, number);
    want[1] = (unsigned)t->count.low;
    want[2] = (unsigned)(t->count.low >> 32);
    want[3] = (unsigned)t->not_latched | ((unsigned)aborted << 1) |
              ((unsigned)(t->records & 0xFF) << 8);
    memcpy(masked, words, sizeof(masked));
    if (aborted && stopped && !t->not_latched)
        masked[3] &= ~1u;
    snprintf(what, sizeof(what), "completion of TIC %d (%d latch records, bit 96 %d)", number,
             latches, stopped);
    words_compare(what, masked, want);
    t->completed = 1;
    while (tic.first_open < tic.tic_count && tic.tics[tic.first_open].completed)
        tic.first_open++;
}

static void timebase_record(const unsigned *words)
{
    int restarts = (int)((words[0] >> 16) & 0xFFu);
    unsigned want[KGT_RECORD_WORDS];
    int k;
    int j;

    for (k = tic.timebase_first; k < tic.timebase_count; k++) {
        if ((tic.timebase[k].restarts & 0xFF) == restarts)
            break;
    }
    if (k == tic.timebase_count) {
        model_error("timebase record of restart %d, which the model has not seen", restarts);
        words_print("ring", words);
        return;
    }

    /* Restarts before it had their records replaced */
    for (j = tic.timebase_first; j < k; j++) {
        fprintf(stderr, "kg_time: timebase record of restart %d replaced by restart %d\n",
                tic.timebase[j].restarts, tic.timebase[k].restarts);
    }
    for (j = 0; j < tic.timebase[k].aborted_until; j++) {
        if (tic.tics[j].abort_possible && !tic.tics[j].completed) {
            model_error("timebase record of restart %d before the completion of TIC %d", restarts,
                        tic_number_of(tic.tics[j].serial));
        }
    }
    record_header(want, KGT_KIND_TIMEBASE, tic.timebase[k].restarts);
    want[1] = (unsigned)tic.timebase[k].c0;
    want[2] = (unsigned)(tic.timebase[k].c0 >> 32);
    words_compare("timebase record", words, want);
    tic.timebase[k].seen = 1;
    tic.timebase_first = k + 1;
}

void kgt_service(void)
{
    int from;
    int to = 0;

    for (from = 0; from < tic.deferred_count; from++) {
        deferred_t *entry = &tic.deferred[from];
        if (latch_compare(entry->tic, entry->channel, entry->words))
            tic.deferred[to++] = *entry;
    }
    tic.deferred_count = to;
}

/* ==========================================================================
 * Event tags
 * ========================================================================== */

static edge_t *edge_add(void)
{
    if (event_state.count == EDGES_MAX) {
        model_error("more than %d event edges in one run", EDGES_MAX);
        return NULL;
    }
    return &event_state.edges[event_state.count++];
}

void kgt_event_enable(int on, count_t count)
{
    event_state.enable = on != 0;
    event_state.enable_response = count;
    event_state.have_enable_write = 1;
}

void kgt_event_edge(count_t low, count_t high)
{
    edge_t *edge;

    if (event_state.have_enable_write && high >= event_state.enable_response &&
        low <= event_state.enable_response + EVENT_CROSSING + 1) {
        model_error("set-up: event edge at count %llu while the enable of count %llu crosses",
                    low, event_state.enable_response);
    }
    if (!event_state.enable)
        return;
    edge = edge_add();
    if (!edge)
        return;
    edge->number = ++event_state.number;
    edge->count = span_of(low, high);
    edge->state = EDGE_QUEUED;
    edge->after_reset = 0;
}

void kgt_event_adc_reset(int high_at_release)
{
    int k;

    for (k = event_state.first; k < event_state.count; k++) {
        if (event_state.edges[k].state == EDGE_QUEUED || event_state.edges[k].state == EDGE_OPTIONAL)
            event_state.edges[k].state = EDGE_LOST;
    }
    event_state.first = event_state.count;
    event_state.number = 0;
    event_state.optional = 0;
    if (high_at_release && event_state.enable) {
        edge_t *edge = edge_add();
        if (!edge)
            return;
        edge->number = ++event_state.number;
        edge->count = span_of(0, 0);
        edge->state = EDGE_OPTIONAL;
        edge->after_reset = 1;
        event_state.optional = 1;
    }
}

void kgt_event_core_reset(count_t count)
{
    int k;

    for (k = event_state.first; k < event_state.count; k++) {
        if (event_state.edges[k].state == EDGE_QUEUED)
            event_state.edges[k].state = EDGE_LOST;
    }
    event_state.enable = 0;
    event_state.enable_response = count;
    event_state.have_enable_write = 1;
}

/* Number the optional edge at count 0 away, as the ADC side did not tag it */
static void event_drop_optional(int index)
{
    int k;

    event_state.edges[index].state = EDGE_LOST;
    for (k = index + 1; k < event_state.count; k++)
        event_state.edges[k].number--;
    event_state.number--;
    event_state.optional = 0;
}

static int event_match(int number, count_t count)
{
    int k;

    for (k = event_state.first; k < event_state.count; k++) {
        const edge_t *edge = &event_state.edges[k];
        if ((edge->state == EDGE_QUEUED || edge->state == EDGE_OPTIONAL) &&
            (int)(edge->number & 0xFF) == number && count >= edge->count.low &&
            count <= edge->count.high)
            return k;
    }
    return -1;
}

static void event_record(const unsigned *words)
{
    int number = (int)((words[0] >> 16) & 0xFFu);
    count_t count = record_count(words);
    unsigned want[KGT_RECORD_WORDS];
    int index = event_match(number, count);
    int k;

    if (index < 0 && event_state.optional) {
        for (k = event_state.first; k < event_state.count; k++) {
            if (event_state.edges[k].state == EDGE_OPTIONAL) {
                event_drop_optional(k);
                break;
            }
        }
        index = event_match(number, count);
    }
    if (index < 0) {
        for (k = event_state.first; k < event_state.count; k++) {
            const edge_t *edge = &event_state.edges[k];
            if (edge->state == EDGE_QUEUED && (int)(edge->number & 0xFF) == number) {
                model_error("event %d tagged at count %llu, the model allows %llu to %llu",
                            number, count, edge->count.low, edge->count.high);
                words_print("ring", words);
                return;
            }
        }
        model_error("event record %d at count %llu, which the model has no edge for", number,
                    count);
        words_print("ring", words);
        return;
    }

    /* Edges before it that never came were dropped */
    for (k = event_state.first; k < index; k++) {
        edge_t *edge = &event_state.edges[k];
        if (edge->state == EDGE_QUEUED || edge->state == EDGE_OPTIONAL) {
            edge->state = EDGE_DROPPED;
            if (edge->after_reset)
                event_state.optional = 0;
        }
    }
    event_state.edges[index].state = EDGE_RECEIVED;
    event_state.optional = 0;

    record_header(want, KGT_KIND_EVENT, number);
    want[1] = (unsigned)count;
    want[2] = (unsigned)(count >> 32);
    words_compare("event record", words, want);
}

int kgt_event_dropped_check(unsigned value)
{
    unsigned sure = 0;
    unsigned open = 0;
    int k;

    for (k = event_state.first; k < event_state.count; k++) {
        int state = event_state.edges[k].state;
        if (state == EDGE_DROPPED)
            sure++;
        else if (state == EDGE_QUEUED || state == EDGE_OPTIONAL)
            open++;
    }
    if (sure > DROP_SATURATE)
        sure = DROP_SATURATE;
    if (sure + open > DROP_SATURATE)
        open = DROP_SATURATE - sure;
    if (value < sure || value > sure + open) {
        model_error("EVENT_STATUS counts %u dropped events, the model %u to %u", value, sure,
                    sure + open);
        return 0;
    }
    return 1;
}

/* ==========================================================================
 * PPS
 * ========================================================================== */

static count_t pps_edge_count(void)
{
    return pps.fraction ? pps.whole + 1 : pps.whole;
}

static unsigned pps_edge_qerr(void)
{
    return pps.fraction ? (unsigned)(0u - pps.fraction) : 0u;
}

static void pps_advance(void)
{
    uint64_t period = pps.period < PPS_PERIOD_MIN ? PPS_PERIOD_MIN : pps.period;
    uint64_t fraction = (uint64_t)pps.fraction + pps.period_fraction;

    pps.whole += period + (fraction >> 32);
    pps.fraction = (uint32_t)fraction;
}

/* Port checks wait while a setting crosses, because its arrival is only
 * bounded. pps_out is exact outside the crossings that can change it. */
static void pps_relax(count_t until, int out_too)
{
    if (!pps.relax || until > pps.relax_until)
        pps.relax_until = until;
    pps.relax = 1;
    if (out_too) {
        if (!pps.relax_out || until > pps.relax_out_until)
            pps.relax_out_until = until;
        pps.relax_out = 1;
    }
}

static void pps_skip_check(count_t now)
{
    if (pps.armed && pps_edge_count() < now + PPS_STEP_LEAD) {
        pps.skipping = 1;
        pps_relax(now + 2, 0);
    }
}

static void pps_apply(const setting_t *setting, count_t now)
{
    switch (setting->reg) {
    case KGT_PPS_CTRL:
        pps.enable = (int)(setting->value & 1u);
        if (!pps.enable)
            pps.high = 0;
        break;
    case KGT_PPS_PERIOD:
        pps.period = setting->value;
        break;
    case KGT_PPS_FRACTION:
        pps.period_fraction = setting->value;
        break;
    case KGT_PPS_WIDTH:
        pps.width = setting->value;
        break;
    case KGT_PPS_START_HI:
        pps.armed = 1;
        pps.whole = ((count_t)setting->value << 32) | pps.reg_start_low;
        pps.fraction = 0;
        pps.steps_after = 0;
        pps.skipping = 0;
        pps_skip_check(now);
        break;
    case KGT_PPS_STEP:
        if (!pps.armed)
            break;
        pps.whole += (count_t)(int64_t)(int32_t)setting->value;
        pps_skip_check(now);
        break;
    default:
        break;
    }
}

/* A step applies to the next edge when that edge is at least 16 counts
 * after the step's arrival, else from the edge after. Arrival lies within
 * 16 counts of the response, so the edge is known at the write unless it
 * falls 16 to 31 counts after the response. */
static int pps_step_write(unsigned value, count_t count)
{
    count_t edge = pps_edge_count();

    if (!pps.armed || pps.skipping)
        return 1;
    if (edge < count + PPS_STEP_LEAD) {
        pps.steps_after += (int32_t)value;
        pps.steps_after_edge = edge;
        return 0;
    }
    if (edge < count + PPS_CROSSING + PPS_STEP_LEAD) {
        model_error("set-up: PPS step written at count %llu, %llu counts before its edge, where "
                    "it can apply to either edge", count, edge - count);
    }
    return 1;
}

void kgt_pps_write(int reg, unsigned value, count_t count)
{
    setting_t *setting;

    switch (reg) {
    case KGT_PPS_CTRL:
        pps.reg_ctrl = value & 1u;
        break;
    case KGT_PPS_PERIOD:
        pps.reg_period = value;
        break;
    case KGT_PPS_FRACTION:
        pps.reg_fraction = value;
        break;
    case KGT_PPS_WIDTH:
        pps.reg_width = value;
        break;
    case KGT_PPS_START_LO:
        pps.reg_start_low = value;
        return;
    case KGT_PPS_START_HI: {
        count_t start = ((count_t)value << 32) | pps.reg_start_low;
        if (start >= count + PPS_STEP_LEAD && start < count + PPS_CROSSING + PPS_STEP_LEAD) {
            model_error("set-up: PPS armed at count %llu for %llu, where the first edge may or "
                        "may not be skipped", count, start);
        }
        break;
    }
    case KGT_PPS_STEP:
        if (!pps_step_write(value, count))
            return;
        break;
    default:
        break;
    }
    if (pps.setting_count == SETTINGS_MAX) {
        model_error("more than %d PPS settings on their way", SETTINGS_MAX);
        return;
    }
    setting = &pps.settings[pps.setting_count++];
    setting->reg = reg;
    setting->value = value;
    setting->response = count;
    setting->arrival = count + PPS_CROSSING;
    pps_relax(setting->arrival + 1, reg == KGT_PPS_CTRL || reg == KGT_PPS_START_HI);
}

static void pps_reset_values(void)
{
    pps.armed = 0;
    pps.enable = 0;
    pps.skipping = 0;
    pps.period = 0;
    pps.period_fraction = 0;
    pps.width = 0;
    pps.steps_after = 0;
    pps.high = 0;
    pps.setting_count = 0;
}

static void pps_record_add(count_t count, unsigned qerr, count_t now)
{
    pps_record_t *record;

    if (!pps.records) {
        pps.records = (pps_record_t *)calloc(EDGES_MAX, sizeof(pps_record_t));
        if (!pps.records) {
            fprintf(stderr, "kg_time: out of memory\n");
            exit(2);
        }
    }
    if (pps.record_count == EDGES_MAX) {
        model_error("more than %d PPS edges in one run", EDGES_MAX);
        return;
    }
    record = &pps.records[pps.record_count++];
    record->number = pps.number;
    record->count = count;
    record->qerr = qerr;
    record->state = (pps.core_in_reset || now <= pps.fifo_closed_until) ? EDGE_DROPPED
                                                                       : EDGE_QUEUED;
}

/* One ADC clock edge: settings that arrived, skipping, the edge itself */
static void pps_step_edge(count_t now)
{
    int k;
    int kept = 0;

    for (k = 0; k < pps.setting_count; k++) {
        if (pps.settings[k].arrival <= now)
            pps_apply(&pps.settings[k], now);
        else
            pps.settings[kept++] = pps.settings[k];
    }
    pps.setting_count = kept;

    if (pps.release_pending && now >= pps.release_at) {
        pps_reset_values();
        pps.release_pending = 0;
    }

    if (pps.high && now >= pps.fall_at)
        pps.high = 0;

    if (pps.armed && pps.skipping) {
        if (pps_edge_count() < now + PPS_STEP_LEAD)
            pps_advance();
        else
            pps.skipping = 0;
        pps_relax(now + 2, 0);
    }
    if (!pps.armed || pps.skipping)
        return;

    if (pps_edge_count() < now) {
        model_error("PPS schedule behind the count (edge %llu at count %llu)", pps_edge_count(),
                    now);
        pps.skipping = 1;
        return;
    }
    if (pps_edge_count() != now)
        return;

    for (k = 0; k < pps.setting_count; k++) {
        if (pps.settings[k].response <= now && pps.settings[k].reg != KGT_PPS_STEP) {
            model_error("set-up: PPS edge at count %llu while a setting written at count %llu "
                        "is on its way", now, pps.settings[k].response);
        }
    }
    if (pps.release_pending)
        model_error("set-up: PPS edge at count %llu while the ADC side takes reset values", now);

    if (pps.enable) {
        pps.number++;
        pps_record_add(now, pps_edge_qerr(), now);
        pps.high = 1;
        pps.fall_at = now + (pps.width ? pps.width : 1);
    }
    pps_advance();
    if (pps.steps_after && pps.steps_after_edge <= now) {
        pps.whole += (count_t)pps.steps_after;
        pps.steps_after = 0;
        pps_skip_check(now);
    }
}

int kgt_pps_port(count_t count, int out, int valid, unsigned qerr)
{
    int found = 0;
    int want_valid;
    int slot;

    if (pps.synced && count != pps.next)
        model_error("PPS port sampled at count %llu, %llu was next", count, pps.next);
    pps.synced = 1;
    pps.next = count + 1;
    pps_step_edge(count);

    want_valid = pps.armed && pps.enable && !pps.skipping;
    if (pps.relax && count > pps.relax_until)
        pps.relax = 0;
    if (pps.relax_out && count > pps.relax_out_until)
        pps.relax_out = 0;

    if (!pps.relax_out && out != pps.high) {
        model_error("pps_out %d after the edge of count %llu, model %d", out, count, pps.high);
        found++;
    }
    if (!pps.relax && valid != want_valid) {
        model_error("pps_qerr_valid %d after the edge of count %llu, model %d", valid, count,
                    want_valid);
        found++;
    } else if (!pps.relax && want_valid && qerr != pps_edge_qerr()) {
        model_error("pps_qerr 0x%08x after the edge of count %llu, model 0x%08x for the edge "
                    "at %llu", qerr, count, pps_edge_qerr(), pps_edge_count());
        found++;
    }

    /* Valid and steady over the last 16 counts before every edge */
    slot = (int)(count % PPS_CROSSING);
    pps.last_qerr[slot] = qerr;
    pps.last_valid[slot] = valid;
    if (want_valid && pps_edge_count() == count + 1) {
        for (slot = 0; slot < PPS_CROSSING; slot++) {
            if (!pps.last_valid[slot] || pps.last_qerr[slot] != pps_edge_qerr()) {
                model_error("pps_qerr not valid and steady at 0x%08x over the 16 counts before "
                            "the edge at %llu", pps_edge_qerr(), count + 1);
                found++;
                break;
            }
        }
        pps.checked_edges++;
    }
    return found;
}

void kgt_pps_sync(count_t count)
{
    pps.next = count;
    pps.synced = 1;
}

void kgt_pps_adc_reset(void)
{
    int k;

    for (k = pps.first; k < pps.record_count; k++) {
        if (pps.records[k].state == EDGE_QUEUED)
            pps.records[k].state = EDGE_LOST;
    }
    pps.first = pps.record_count;
    pps.number = 0;
    pps.armed = 0;
    pps.skipping = 0;
    pps.high = 0;
    pps.steps_after = 0;
    pps.setting_count = 0;
    pps.release_pending = 0;

    /* The ADC side takes the core's settings again after the release */
    pps.enable = (int)pps.reg_ctrl;
    pps.period = pps.reg_period;
    pps.period_fraction = pps.reg_fraction;
    pps.width = pps.reg_width;
    pps.next = 0;
    pps.synced = 1;
    pps.fifo_closed_until = FIFO_CLOSED;
    pps_relax(ADC_RESET_TAKE, 1);
}

void kgt_pps_core_reset(count_t count)
{
    int k;

    for (k = pps.first; k < pps.record_count; k++) {
        if (pps.records[k].state == EDGE_QUEUED)
            pps.records[k].state = EDGE_LOST;
    }
    pps.core_in_reset = 1;
    (void)count;
}

void kgt_pps_core_release(count_t count)
{
    pps.core_in_reset = 0;
    pps.release_pending = 1;
    pps.release_at = count + PPS_RESET_TAKE;
    pps.fifo_closed_until = count + FIFO_CLOSED;
    pps_relax(pps.release_at + 1, 1);
    pps.reg_ctrl = 0;
    pps.reg_period = 0;
    pps.reg_fraction = 0;
    pps.reg_width = 0;
    pps.reg_start_low = 0;
}

int kgt_pps_edges(void)
{
    return (int)pps.number;
}

int kgt_pps_checked(void)
{
    return pps.checked_edges;
}

int kgt_pps_next(count_t *count, unsigned *qerr)
{
    *count = pps_edge_count();
    *qerr = pps_edge_qerr();
    return pps.armed;
}

static void pps_record_in(const unsigned *words)
{
    int number = (int)((words[0] >> 16) & 0xFFu);
    unsigned want[KGT_RECORD_WORDS];
    int k;

    for (k = pps.first; k < pps.record_count; k++) {
        if (pps.records[k].state == EDGE_QUEUED && (int)(pps.records[k].number & 0xFF) == number)
            break;
    }
    if (k == pps.record_count) {
        model_error("PPS record %d, which the model has not produced or has dropped", number);
        words_print("ring", words);
        return;
    }
    {
        int j;
        for (j = pps.first; j < k; j++) {
            if (pps.records[j].state == EDGE_QUEUED)
                pps.records[j].state = EDGE_DROPPED;
        }
    }
    pps.records[k].state = EDGE_RECEIVED;
    record_header(want, KGT_KIND_PPS, number);
    want[1] = (unsigned)pps.records[k].count;
    want[2] = (unsigned)(pps.records[k].count >> 32);
    want[3] = pps.records[k].qerr;
    words_compare("PPS record", words, want);
}

int kgt_pps_dropped_check(unsigned value)
{
    unsigned sure = 0;
    unsigned open = 0;
    int k;

    for (k = pps.first; k < pps.record_count; k++) {
        if (pps.records[k].state == EDGE_DROPPED)
            sure++;
        else if (pps.records[k].state == EDGE_QUEUED)
            open++;
    }
    if (sure > DROP_SATURATE)
        sure = DROP_SATURATE;
    if (sure + open > DROP_SATURATE)
        open = DROP_SATURATE - sure;
    if (value < sure || value > sure + open) {
        model_error("EVENT_STATUS counts %u dropped PPS records, the model %u to %u", value, sure,
                    sure + open);
        return 0;
    }
    return 1;
}

/* ==========================================================================
 * Entry points
 * ========================================================================== */

void kgt_reset(int channels)
{
    kgt_core_reset();
    num_channels = channels < 1 || channels > CHANNELS_MAX ? CHANNELS_MAX : channels;
    errors = 0;
    memset(records_by_kind, 0, sizeof(records_by_kind));

    free(event_state.edges);
    memset(&event_state, 0, sizeof(event_state));
    event_state.edges = (edge_t *)calloc(EDGES_MAX, sizeof(edge_t));

    free(pps.records);
    memset(&pps, 0, sizeof(pps));
    if (!event_state.edges) {
        fprintf(stderr, "kg_time: out of memory\n");
        exit(2);
    }
}

int kgt_record(const unsigned *words16)
{
    int before = errors;
    int kind = (int)(words16[0] & 15u);

    records_by_kind[kind]++;
    if ((words16[0] & 0xFFF0u) != 0 && kind != KGT_KIND_TIC_LATCH) {
        model_error("record of kind %d with a sub-band or channel in its header", kind);
        words_print("ring", words16);
    }
    switch (kind) {
    case KGT_KIND_TIC_LATCH:
        latch_record(words16);
        break;
    case KGT_KIND_TIC_DONE:
        done_record(words16);
        break;
    case KGT_KIND_EVENT:
        event_record(words16);
        break;
    case KGT_KIND_PPS:
        pps_record_in(words16);
        break;
    case KGT_KIND_TIMEBASE:
        timebase_record(words16);
        break;
    default:
        model_error("measurement ring holds a record of kind %d", kind);
        words_print("ring", words16);
        break;
    }
    return errors - before;
}

int kgt_finish(count_t latest)
{
    int k;

    kgt_service();
    for (k = 0; k < tic.deferred_count; k++) {
        model_error("latch record of channel %d for TIC %d was never compared: the channel model "
                    "did not reach its TIC sample", tic.deferred[k].channel,
                    tic_number_of(tic.tics[tic.deferred[k].tic].serial));
    }
    for (k = tic.first_open; k < tic.tic_count; k++) {
        const tic_t *t = &tic.tics[k];
        if (!t->completed && t->count.high < latest) {
            model_error("TIC %d (count %llu) never completed", tic_number_of(t->serial),
                        t->count.low);
        }
    }
    for (k = tic.timebase_first; k < tic.timebase_count; k++) {
        model_error("timebase record of restart %d (C0 %llu) never reached the ring",
                    tic.timebase[k].restarts, tic.timebase[k].c0);
    }
    if (tic.open_attempt)
        model_error("a TIC outcome was never settled");
    return errors;
}

int kgt_errors(void)
{
    return errors;
}

int kgt_records(int kind)
{
    return kind >= 0 && kind < 16 ? records_by_kind[kind] : 0;
}
