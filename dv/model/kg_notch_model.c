/* ==========================================================================
 * kg_notch_model.c : adaptive notch reference model
 * ========================================================================== */

#include "kg_notch_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Constants and helpers
 * ========================================================================== */

#define BANDS          3
#define NOTCHES        2
#define TABLE_SIZE     1024
#define TABLE_AMPL     2047.0
#define PHASE_BITS     24
#define PHASE_MASK     ((1u << PHASE_BITS) - 1)
#define TABLE_SHIFT    (PHASE_BITS - 10)
#define START_FREQ     (1u << 22)
#define AMP_SHIFT      8
#define TONE_SHIFT     15
#define TONE_ROUND     (1 << 14)
#define STEP_SHIFT     3
#define STEP_ROUND     4
#define AMP_MAX        ((INT64_C(1) << 26) - 1)
#define AMP_MIN        (-(INT64_C(1) << 26))
#define SAMPLE_MAX     8191
#define SAMPLE_MIN     (-8192)
#define WINDOW_LOG2    10
#define WINDOW_SIZE    (1 << WINDOW_LOG2)
#define SHIFT_RESET    4
#define HISTORY_STEP   1024

static int64_t shift_floor(int64_t value, int bits)
{
    if (value >= 0)
        return value >> bits;
    return -((-value - 1) >> bits) - 1;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : value > high ? high : value;
}

static int sign64(int64_t value)
{
    return (value > 0) - (value < 0);
}

/* ==========================================================================
 * State
 * ========================================================================== */

typedef struct {
    int64_t  amp_i;
    int64_t  amp_q;
    uint32_t phase;
    uint32_t freq;
} notch_t;

typedef struct {
    int       enable[NOTCHES];
    int       shift;
    unsigned  written;
    int       have_written;
    int       started;
    int       enabled_in_window[NOTCHES];
    notch_t   notch[NOTCHES];
    unsigned *history;
    int       windows;
    int       capacity;
} band_t;

static struct {
    int    ready;
    int    table_cos[TABLE_SIZE];
    int    table_sin[TABLE_SIZE];
    band_t band[BANDS];
} nm;

static void notch_start(notch_t *notch, int j)
{
    notch->amp_i = 0;
    notch->amp_q = 0;
    notch->phase = 0;
    notch->freq = j == 0 ? START_FREQ : (0u - START_FREQ) & PHASE_MASK;
}

static void model_ready(void)
{
    const double pi = 3.14159265358979323846;
    int p;
    int b;
    int j;

    if (nm.ready)
        return;
    for (p = 0; p < TABLE_SIZE; p++) {
        nm.table_cos[p] = (int)lround(TABLE_AMPL * cos(2.0 * pi * p / TABLE_SIZE));
        nm.table_sin[p] = (int)lround(TABLE_AMPL * sin(2.0 * pi * p / TABLE_SIZE));
    }
    for (b = 0; b < BANDS; b++) {
        nm.band[b].shift = SHIFT_RESET;
        for (j = 0; j < NOTCHES; j++)
            notch_start(&nm.band[b].notch[j], j);
    }
    nm.ready = 1;
}

static int band_ok(int band)
{
    if (band >= 0 && band < BANDS)
        return 1;
    fprintf(stderr, "kg_notch: band %d out of range\n", band);
    return 0;
}

/* Settings written take effect here. A notch whose enable changes starts
 * from its start state, and a SHIFT change keeps the state. */
static void settings_take(band_t *band)
{
    int j;

    if (band->have_written) {
        for (j = 0; j < NOTCHES; j++) {
            int enable = (int)((band->written >> j) & 1u);
            if (enable != band->enable[j])
                notch_start(&band->notch[j], j);
            band->enable[j] = enable;
        }
        band->shift = (int)((band->written >> 4) & 15u);
        band->have_written = 0;
    }
    for (j = 0; j < NOTCHES; j++)
        band->enabled_in_window[j] = band->enable[j];
}

static void history_add(band_t *band, unsigned word)
{
    if (band->windows == band->capacity) {
        int capacity = band->capacity + HISTORY_STEP;
        unsigned *grown = (unsigned *)realloc(band->history, (size_t)capacity * sizeof(unsigned));
        if (!grown) {
            fprintf(stderr, "kg_notch: out of memory\n");
            exit(2);
        }
        band->history = grown;
        band->capacity = capacity;
    }
    band->history[band->windows++] = word;
}

/* ==========================================================================
 * Entry points
 * ========================================================================== */

void kgn_reset(void)
{
    int b;

    model_ready();
    for (b = 0; b < BANDS; b++) {
        free(nm.band[b].history);
        memset(&nm.band[b], 0, sizeof(nm.band[b]));
    }
    nm.ready = 0;
    model_ready();
}

void kgn_config(int band, unsigned value)
{
    band_t *state;

    model_ready();
    if (!band_ok(band))
        return;
    state = &nm.band[band];
    state->written = value;
    state->have_written = 1;
    if (!state->started)
        settings_take(state);
}

void kgn_restart(void)
{
    int b;
    int j;

    model_ready();
    for (b = 0; b < BANDS; b++) {
        band_t *band = &nm.band[b];
        for (j = 0; j < NOTCHES; j++)
            notch_start(&band->notch[j], j);
        settings_take(band);
        band->started = 0;
        band->windows = 0;
    }
}

void kgn_sample(int band, unsigned long long index, int blanked, int *i, int *q)
{
    band_t *state;
    int64_t tone_i[NOTCHES];
    int64_t tone_q[NOTCHES];
    int64_t u[NOTCHES];
    int64_t w[NOTCHES];
    int64_t y_i;
    int64_t y_q;
    int j;

    model_ready();
    if (!band_ok(band))
        return;
    state = &nm.band[band];
    if (state->started && (index & (WINDOW_SIZE - 1)) == 0)
        settings_take(state);
    state->started = 1;

    /* Tone estimates, steps 1 to 3 */
    for (j = 0; j < NOTCHES; j++) {
        const notch_t *notch = &state->notch[j];
        int p = (int)(notch->phase >> TABLE_SHIFT);
        int64_t b_i = shift_floor(notch->amp_i, AMP_SHIFT);
        int64_t b_q = shift_floor(notch->amp_q, AMP_SHIFT);

        u[j] = nm.table_cos[p];
        w[j] = nm.table_sin[p];
        tone_i[j] = shift_floor(b_i * u[j] - b_q * w[j] + TONE_ROUND, TONE_SHIFT);
        tone_q[j] = shift_floor(b_i * w[j] + b_q * u[j] + TONE_ROUND, TONE_SHIFT);
    }

    /* Output, step 4 */
    if (blanked) {
        y_i = 0;
        y_q = 0;
    } else {
        y_i = clamp64(*i - tone_i[0] - tone_i[1], SAMPLE_MIN, SAMPLE_MAX);
        y_q = clamp64(*q - tone_q[0] - tone_q[1], SAMPLE_MIN, SAMPLE_MAX);
    }

    /* Phase, then amplitude and frequency, steps 5 and 6 */
    for (j = 0; j < NOTCHES; j++) {
        notch_t *notch = &state->notch[j];
        int64_t e_i;
        int64_t e_q;
        int64_t d;

        if (!state->enable[j])
            continue;
        notch->phase = (notch->phase + notch->freq) & PHASE_MASK;
        if (blanked)
            continue;
        e_i = y_i * u[j] + y_q * w[j];
        e_q = y_q * u[j] - y_i * w[j];
        notch->amp_i = clamp64(notch->amp_i + shift_floor(e_i + STEP_ROUND, STEP_SHIFT), AMP_MIN,
                               AMP_MAX);
        notch->amp_q = clamp64(notch->amp_q + shift_floor(e_q + STEP_ROUND, STEP_SHIFT), AMP_MIN,
                               AMP_MAX);
        d = y_i * tone_q[j] - y_q * tone_i[j];
        notch->freq = (uint32_t)((int64_t)notch->freq - sign64(d) * (INT64_C(1) << state->shift)) &
                      PHASE_MASK;
    }

    *i = (int)y_i;
    *q = (int)y_q;

    /* Window end: NOTCH_FREQ */
    if ((index & (WINDOW_SIZE - 1)) == WINDOW_SIZE - 1) {
        unsigned word = 0;
        for (j = 0; j < NOTCHES; j++) {
            if (state->enabled_in_window[j])
                word |= ((state->notch[j].freq >> 8) & 0xFFFFu) << (16 * j);
        }
        history_add(state, word);
    }
}

int kgn_windows(int band)
{
    model_ready();
    return band_ok(band) ? nm.band[band].windows : 0;
}

unsigned kgn_window_frequency(int band, int window)
{
    model_ready();
    if (!band_ok(band) || window < 0 || window >= nm.band[band].windows)
        return 0;
    return nm.band[band].history[window];
}

unsigned kgn_frequency(int band, int notch)
{
    model_ready();
    if (!band_ok(band) || notch < 0 || notch >= NOTCHES)
        return 0;
    return nm.band[band].notch[notch].freq;
}
